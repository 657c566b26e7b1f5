Protocol models
---------------

The ordering and replay rules of the pool were checked in two Murphi models
before the hazard unit and the replay sequencer were built. The message model
(``model/edg_messages.m``) covers hosts, credits, channel queues, commit,
same-line chaining, memory, responses, capture and replay. The hazard model
(``model/edg_hazard.m``) steps one channel's hazard unit cycle by cycle, and
its capture cases place the arbiter's capture rule and the host queues in
front of it. Both are checked with Rumur, whose verifier is C compiled with
``-O2 -mcx16``. ``make model`` runs ``model/run_models.sh``, which builds
every model case, limits each verifier run to five minutes and prints a
result line for each model, followed by one line per case. It fails on any
error, time-out or missing tool, and on a fix-off case that does not report
its expected counterexample. It is not part of CI. The verifiers of a model
are compiled in parallel and then run one at a time.

.. list-table:: Model run settings
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``MODEL_ONLY``
     - every case
     - regular expression over case names. A model with no matching case
       fails
   * - ``MODEL_BUILD_DIR``
     - a new temporary folder
     - folder for the generated verifiers and logs
   * - ``MODEL_TIME_LIMIT``
     - 300
     - seconds per verifier run
   * - ``MODEL_THREADS``
     - the verifier's own choice
     - threads of a verifier run that must pass
   * - ``MODEL_JOBS``
     - processor count
     - verifiers compiled at once

Fields that a state does not use (free CAM entries, empty queue and log
slots, the streams and logs of a finished run) are set to undefined, so that
states that differ only in dead fields are not counted twice. Hosts in the
message model, and tracker entries, lines, hosts and filter buckets in the
hazard model, are scalarsets, and the verifier applies symmetry reduction to
them.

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
* Each of the three parts of the capture rule's in-flight test is needed.
  Without the compare with the grant picked one cycle before the pick
  (which commits in the pick's own cycle), two hosts' heads of one line in
  one cycle are granted in consecutive cycles. Without the compare with the
  grant committed one cycle before the pick, a head of a line picked two
  cycles earlier is granted while that grant is in H2. Without the filter lookup, a head is granted
  while an older command of its line is at memory.
* Without the rule against consecutive grants of one host (DR17), a host's
  entry behind a granted head is granted on the head's test, although it
  has the same line.
* A filter that lowers its count when the command issues, instead of at its
  R or B, under-counts a command that is at memory.
* A filter that lowers a bucket only once when two of its commands complete
  in one cycle keeps the bucket raised for ever, and every later head of
  its lines waits for ever.
* Without the drain at the start of a capture, a head is granted under the
  rule while a command of its line committed before the start is in flight,
  because the filter holds only commands committed under the rule.
* With strict issue set by the mode of the cycle instead of by a flag of
  each entry (DR17), an entry committed after the stop that was woken from
  its line issues ahead of an entry committed under the rule.

Hazard model
~~~~~~~~~~~~

The model holds one channel's CAM, the H1 and H2 registers and the issue
queues. A CAM entry holds valid, line, youngest flag, successor link, a
strict flag and a phase (waiting, ready or issued). One rule firing is one
clock cycle. The inputs of a cycle are chosen freely: at most one grant, of
any free entry and any line, up to two completions of any issued entries,
and the tracker's issue ready. The cycle then proceeds as follows.

#. The issue queues present their heads. Entries committed under the
   capture rule (strict entries) are held in one queue in commit order, and
   a waiting head blocks it. The live queues issue only while that queue is
   empty. Among them the queue of woken entries goes ahead of the queue of
   new entries.
#. H1 compares the grant line with every valid youngest CAM entry and with
   the request in H2. The H2 match takes priority, the entry that H2 links
   in this cycle is masked, and entries completing in this cycle are masked.
#. H2 re-qualifies its registered match. If the matched entry has left the
   CAM or completes in this cycle, the new entry is ready, otherwise it
   waits and the matched entry records it as successor and loses its
   youngest flag. The new entry is written as youngest. A strict entry
   joins the strict queue whether it waits or not, and a live entry that is
   ready joins the new queue.
#. Each completion clears its CAM entry and places its successor in a
   woken register. A woken entry becomes ready in the next cycle, and a live
   one then joins the woken queue.
#. H1 moves to H2 with its match, and the grant input becomes H1.

An entry that is written or woken in a cycle can issue from the next cycle.
An entry can be granted again from the second cycle after its completion,
which is the earliest the tracker can free it and the arbiter register a new
grant of it.

Capture rule
^^^^^^^^^^^^

With ``HOST_QUEUES`` set, grants come from the arbiter instead of the free
input. Each host has a queue of ``QUEUE_DEPTH`` lines for the channel, into
which a request of any line can be placed between two cycles. The arbiter
picks one eligible host in a cycle, or none, because the rates, weights and
in-flight limit that choose among candidates are not modelled, and the pick
takes a free tracker entry. The picked head leaves its queue, and the grant
is in H1 (the commit) in the next cycle. A pick made while the rule holds is
strict. The eligibility of each host for the next cycle is formed at the end
of a cycle from its head in that cycle, as follows.

* The head is eligible only if it was present and was not picked, or was
  picked with a second entry behind it.
* While the rule holds, the host is not eligible if it was picked in this
  cycle.
* While the rule holds, the head is not eligible if its bucket count is not
  zero as the filter stood in this cycle, if its line equals that of the
  grant in H1 (committed in this cycle), or if its line equals that of the
  grant picked in this cycle for another host (committed in the next cycle,
  the cycle of the pick this flag serves).
* During the drain no head is eligible.

A picked head is tested with the line it had, because the line of the entry
behind it is not known in time. The filter has ``BUCKETS`` counts. A count
is raised at the end of the cycle in which a strict grant is in H1 and
lowered at the end of the cycle of each completion of a strict entry. The
hash of the filter is fixed at reset: one line has a bucket of its own and
the other lines share the second bucket, so two lines of that bucket give
false hits.

``CAPTURE`` lets the rule start and stop at the end of any cycle. At a start
the drain begins and lasts until the CAM and both pipeline registers are
empty, that is until every command picked before the start has completed.
``STRICT_ORDER`` holds the rule from reset.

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
     - 1 holds the capture rule from reset, so every entry is strict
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
   * - ``HOST_QUEUES``
     - 0
     - 1 takes grants from the host queues through the arbiter
   * - ``HOSTS``, ``QUEUE_DEPTH``, ``BUCKETS``
     - 2, 2, 2
     - hosts, queue entries per host and filter buckets
   * - ``CAPTURE``
     - 0
     - 1 starts and stops the rule in any cycle, 2 only stops it, once, after
       it has held from reset
   * - ``PICK_COMPARE``
     - 1
     - 0 removes the compare with the grant picked one cycle before the
       pick, which commits in the cycle of the pick
   * - ``COMMIT_COMPARE``
     - 1
     - 0 removes the compare with the grant committed one cycle before the
       pick
   * - ``FILTER_LOOKUP``
     - 1
     - 0 removes the filter from the eligibility
   * - ``NO_BACK_TO_BACK``
     - 1
     - 0 lets a host be granted in consecutive cycles under the rule
   * - ``DROP_AT_COMPLETION``
     - 1
     - 0 lowers the filter count when the command issues
   * - ``TWO_DROPS``
     - 1
     - 0 lowers a bucket only once in a cycle with two of its completions
   * - ``START_DRAIN``
     - 1
     - 0 removes the drain at the start
   * - ``STRICT_PER_ENTRY``
     - 1
     - 0 issues strictly only while the rule holds, so that the strict queue
       joins the new queue at the stop

The properties are checked in every reachable state.

.. list-table:: Hazard model properties
   :header-rows: 1

   * - Property
     - Kind
   * - no two entries of one line are issued and not completed at once
     - assertion at issue
   * - each line issues in grant order
     - assertion at issue, against a per-line record of grant order
   * - no entry issues ahead of an earlier strict entry, and no strict entry
       ahead of any earlier entry
     - assertion at issue, against a record of grant order from the oldest
       strict entry not yet issued
   * - a head is picked under the rule only if no command of its line is in
       H1, in H2 or in the CAM (waiting, ready or at memory)
     - assertion at the pick
   * - every bucket count is at least the number of strict commands of the
       bucket committed in an earlier cycle and not completed
     - invariant
   * - a wake-up finds its successor waiting, and no entry is linked twice
     - assertions
   * - one youngest entry per line, youngest exactly when there is no
       successor, a successor is a waiting entry of the same line, every
       waiting entry has exactly one predecessor, and a woken entry is still
       waiting and no longer named as a successor
     - invariants
   * - from every reachable state a state with empty host queues, an empty
       CAM and an empty pipeline can be reached (every head is granted, no
       lost wake-up, no deadlock)
     - liveness, with stuttering deadlock detection

Cover properties make the capture cases reach a head held by a false hit
and two strict commands of one bucket in flight (cases with three lines), a
head held by the drain (``CAPTURE`` 1) and a live entry waiting behind a
strict one (``CAPTURE`` 1 or 2). Each cover holds trivially in a case that
cannot reach it. A cover that is not reached is an error of the run.

The rule case has two hosts, three lines, three entries and queues of two,
the smallest size at which two hosts' requests collide, a host's entry
follows its head and the filter gives false hits. Under the rule no more entries can be in flight than there are
lines, and with four entries the rule case has the same 8,286 states as with
three. The rule case holds the rule from reset, so that its liveness check
covers a rule that never ends. The start and stop cases cover the drain and
the end of the rule, and their liveness check admits a stop on the way. One
runs with two lines, which share no bucket, and queues of two, the other
with three lines and queues of one. With three lines and queues of two the
start and stop case has 363,533 states and ran without error in four
minutes on two threads of a loaded machine, so it is left out of ``make
model`` for its time. The strict-issue case holds the rule from reset and
stops it once, with two lines, three entries and queues of two, so that
entries committed under the rule can still wait to issue when live entries
arrive behind them.

The model leaves out ``hazard_arbiter_ready_o``, so grants may arrive in
every cycle. This admits more behaviour than the design, and so do free
picks among eligible hosts, requests of any line at any time and a start
in any cycle after a stop (the design needs a flush, an arm and a trigger in
between, or an idle pool for a replay). It also leaves out the opcode, the
split of completions into an R port and a B port (any two issued entries may
complete in one cycle), the cycle between the R or B and the hazard
completion (both fall in one cycle), the rule that a new entry goes after
four woken entries in a row, and reset. Of the capture rule it leaves out
the hold of young heads and the rule against consecutive grants while
armed, the second and third steps of the drain (pre-cut requests first),
the replay gate of one named host at half rate and the lossless hold, which
only remove grants, and the log requester, whose commands to the trace
region never share a line with a host command. The design's hash is
replaced by the fixed hash above.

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
all three, so the message model was not run again for them. It does not
contain the capture rule's in-flight test, the rule that a host is not
granted in two consecutive cycles under it, the start drain, or a channel's
return to live mode at the end of its own log. The capture cases of the
hazard model check the first two on one channel, the drain as far as its
first step, and the return to live mode as the end of the rule.

Results
~~~~~~~

The figures below are from one run of ``model/run_models.sh`` (``make model``)
with Rumur 2025.02.02 and the verifiers' default threads, on a machine of
eight cores shared with other jobs. The run took seven minutes, of which the
hazard model took three. The time is the verifier's own and varies with the
load of the machine. The three-line replay case took between 50 and 154
seconds in earlier runs, and ran into its five-minute limit in a run under a
load average of about 55. Compiling the generated C takes most of the rest.
This Rumur counts more states for the hazard cases than the one used before,
for the same model.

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
     - 391
     - 0
   * - ``hazard_strict_4x2``
     - ``STRICT_ORDER=1``
     - no error
     - 242
     - 0
   * - ``hazard_live_6x3``
     - ``ENTRIES=6 LINES=3``
     - no error
     - 6,725
     - 20
   * - ``hazard_strict_6x3``
     - ``ENTRIES=6 LINES=3 STRICT_ORDER=1``
     - no error
     - 6,327
     - 17
   * - ``hazard_no_h1_mask``
     - ``H1_MASK_COMPLETING=0``
     - no error
     - 407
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
     - 343
     - 0
   * - ``capture_rule``
     - ``HOST_QUEUES=1 STRICT_ORDER=1 LINES=3 ENTRIES=3``
     - no error
     - 8,286
     - 4
   * - ``capture_switch``
     - ``HOST_QUEUES=1 CAPTURE=1 LINES=2 ENTRIES=3``
     - no error
     - 29,262
     - 11
   * - ``capture_switch_3_lines``
     - ``HOST_QUEUES=1 CAPTURE=1 LINES=3 ENTRIES=3 QUEUE_DEPTH=1``
     - no error
     - 30,944
     - 11
   * - ``capture_no_pick_compare``
     - as ``capture_rule``, ``PICK_COMPARE=0``
     - head granted with its line in flight (CR-1)
     - 171
     - 0
   * - ``capture_no_commit_compare``
     - as ``capture_rule``, ``COMMIT_COMPARE=0``
     - head granted with its line in flight (CR-2)
     - 315
     - 0
   * - ``capture_no_filter``
     - as ``capture_rule``, ``FILTER_LOOKUP=0``
     - head granted with its line in flight (CR-3)
     - 526
     - 0
   * - ``capture_back_to_back``
     - as ``capture_rule``, ``NO_BACK_TO_BACK=0``
     - head granted with its line in flight (CR-4)
     - 197
     - 0
   * - ``capture_drop_at_issue``
     - as ``capture_rule``, ``DROP_AT_COMPLETION=0``
     - filter under-counts (CR-5)
     - 301
     - 0
   * - ``capture_one_drop``
     - as ``capture_rule``, ``TWO_DROPS=0``
     - deadlock (CR-6)
     - 8,490
     - 2
   * - ``capture_no_drain``
     - as ``capture_switch``, ``START_DRAIN=0``
     - head granted with its line in flight (CR-7)
     - 497
     - 0
   * - ``capture_strict_by_mode``
     - ``HOST_QUEUES=1 STRICT_ORDER=1 CAPTURE=2 LINES=2 ENTRIES=3 STRICT_PER_ENTRY=0``
     - issue ahead of an earlier strict entry (CR-8)
     - 12,508
     - 2
   * - ``messages_replay``
     - design
     - no error
     - 2,690,787
     - 15
   * - ``messages_replay_3_lines``
     - ``LINES=3``
     - no error
     - 14,757,191
     - 76
   * - ``messages_replay_shared_entry``
     - ``TRACKERS=3``
     - no error
     - 2,805,219
     - 15
   * - ``messages_release``
     - ``EXTENT_RELEASE=1``
     - no error
     - 3,961,152
     - 28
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
* The in-flight test that serves a pick in cycle t is formed in cycle t-1.
  It takes the filter as it stood in cycle t-1, which holds the commits up
  to cycle t-2, and compares the head with the grant committed in cycle t-1
  and with the grant picked in cycle t-1, which commits in cycle t. The
  commit of the previous cycle and of the same cycle in the capture rule
  are these two grants, counted from the pick.
* A bucket count rises at the end of the cycle of the commit, and falls at
  the end of the cycle of the R or B or later. An R and a B of one bucket
  in one cycle lower it by two.
* The compare with the grant picked one cycle before the pick leaves out
  the host's own grant, which is the entry ahead of its head and is covered by
  the rule against consecutive grants.
* A grant is committed under the rule when the rule holds in its pick
  cycle, even if its registered grant falls in the first cycle after the
  stop. A grant picked before the first cycle of the rule is committed
  before the start, and the drain waits for it.
* The first host grant after the start can be picked in the cycle after
  the R or B of the last command committed before the start.
* The pick in the first cycle after the stop follows live mode. A host
  granted in the last cycle of the rule can be granted again at once, and
  the line of the grant may be in flight.
* Every entry committed after the stop, woken or new, issues after every
  entry committed under the rule.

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

In the capture tests, the rule holds from cycle 1 and nothing is in flight
before, unless a test says otherwise. A head at cycle n means the host's
queue head for the channel is present in cycle n (the request was at the
port in cycle n-5), a pick at cycle n commits (the registered grant) in
cycle n+1, and issue and completion are counted as in the hazard tests, a
completion being the R or B handshake. Hosts A and B are any two hosts,
and X, Y and Z are pool lines of one channel, where X and Z share a filter
bucket and Y does not. Each test must run with the arbiter checker, whose
assertions refuse a strict grant of a line that a strict command holds in
flight and a host grant while a command committed before the start is in
flight, and with the
hazard checker, which refuses an issue ahead of an earlier strict entry.

CR-1, two heads of one line in one cycle (pick compare)
   A and B have heads of X from cycle 1, and A is picked at cycle 2.
   Without the compare, B is eligible for cycle 3 and is picked in the
   cycle A commits, and links behind A in the hazard unit. The design must
   not pick B before A's completion. A head of Y at a third host from cycle
   2 must be picked and issued without waiting for A's completion.

CR-2, a head of the line committed in the previous cycle (commit compare)
   A's head of X is picked at cycle 2 from a queue of one, and A's next
   request, of X as well, reaches the head at cycle 3, its message two
   cycles after the first. Without the compare, the filter does not yet hold
   the first grant, so the second is picked at cycle 4, while the first is
   in H2. The design must not pick it before the first completes. B's head
   of X appearing at cycle 3 must be held the same way.

CR-3, a head of a line at memory (filter)
   A's X is picked at cycle 2, and B's head of X appears at cycle 4. Without
   the filter lookup, B is picked at cycle 5 while A is in the CAM. The
   design must hold B until A's completion. A head of Z must be held too (a
   false hit), and a head of Y must not.

CR-4, one host's entry behind its head (no consecutive grants)
   A's queue holds X and X, its head from cycle 1, and the first is picked
   at cycle 2. Without the rule, A stays eligible on the test of the head
   that left, and the second X is picked at cycle 3. The design must not
   grant A at cycle 3, and must hold the second X until the first
   completes.

CR-5, filter lowered at issue
   A's X is picked at cycle 2 and issued at cycle 5, and memory holds its R
   or B. B's head of X is present from cycle 2. With the count lowered at
   issue, B can be picked from cycle 6 while A is at memory. The design must
   hold B until A's R or B.

CR-6, an R and a B of one bucket in one cycle
   A reads X and B writes Z, picked at cycles 2 and 3, and the R of X and
   the B of Z arrive in one cycle. A filter that lowers the bucket once
   stays raised, and every later head of X or Z waits for ever, which stops
   the channel under the rule. The design must grant a later read of X and
   write of Z within a memory round trip. The specification does not give
   the hash. With the design's hash, pool lines p and p xor 0x4008 share a
   bucket and a channel in every build.

CR-7, a command of the head's line in flight at the start (drain)
   A's X is picked three cycles before the first cycle of the rule and has
   not completed, and B's head of X is present in the last cycle before the
   rule. Without the drain, B is picked in the first cycle of the rule,
   because the filter holds only strict commands. The design must grant no
   host request until A's X completes.

CR-8, strict entries queued at the stop (strict issue per entry)
   A's X is picked at cycle 2, B's Y at cycle 3, and the rule ends after
   cycle 3. A's next X is picked at cycle 4 in live mode and links behind
   the first. Issue ready is high only at cycles 6 and 9, and the first X
   completes at cycle 7, so the second X is woken while Y waits. With
   strict issue set by the mode, Y joins the new queue and the woken X
   issues at cycle 9 ahead of it. The design must issue Y before the second
   X. At the top level, AR and AW back-pressure lowers issue ready only once
   the tracker's issue stage holds eight commands of the channel, so the
   test must keep that many commands waiting behind X to hold Y in the
   hazard unit.
