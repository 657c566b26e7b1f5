Protocol models
---------------

The ordering and replay rules of the pool were checked in two Murphi models
before the hazard unit and the replay sequencer were built. The message model
(``model/edg_messages.m``) covers hosts, credits, channel queues, commit,
same-line chaining, memory, responses, capture and replay. The hazard model
(``model/edg_hazard.m``) steps one channel's hazard unit cycle by cycle, and
its capture cases place the arbiter's capture rule and the host queues in
front of it. The rules of coherent sharing were checked in two further
models before the snoop filter and the snoop path were built, the coherence
model (``model/edg_coherence.m``) of the messages and the filter model
(``model/edg_filter.m``) of one channel's filter pipeline, cycle by cycle,
described at the end of this chapter. Every model is checked with Rumur,
whose verifier is C compiled with ``-O2 -mcx16``. Each model keeps its cases
in a file beside it (``model/NAME.cases``), and ``make model`` runs
``model/run_models.sh``, which builds every case of every model, limits each
verifier run to five minutes and prints a result line for each model,
followed by one line per case. It fails on any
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

Coherence model
~~~~~~~~~~~~~~~

The message model of coherent sharing (``model/edg_coherence.m``) checks
the protocol of the snoop filter, the eviction requester and the snoops
before their RTL is written. It holds one channel, two hosts with caches
(three in three cases) and two lines of a coherent extent. The filter has
one set of one way, so a miss on one line makes the other a victim. Each
commit reads and writes the filter in one step, in commit order, and the
cycles of the filter pipeline are left to the filter pipeline model. Rules
interleave freely, one message or step per firing.

* A host caches a line as shared or owned. It sends RDS, RDO, RD or WR for
  a line it does not hold, and RDO also from a shared copy. It makes silent stores to an owned line, sends WB when an
  owned line leaves, and drops a clean line either with EVC or silently.
  Each host has one request per line outstanding at most, and two cached or
  uncached requests per run. Writebacks and EVC are not counted.
* Requests wait in the host's channel queue and commit in arrival order. The
  arbiter commits any host head, or the head of the victim buffer as an
  eviction commit. A host's heads are held while both of its victim slots
  are taken.
* A commit reads the line's state from the set or, on a hit there, from the
  victim buffer, and writes the outcome back in the same step. The outcome
  table of the architecture plan is followed, together with the decisions
  listed below. A miss that gains holders takes the way, and the old line
  moves to the victim buffer in a slot of the requester. The commit plans
  the snoops (SNP_DATA to the owner for RDS and RD, SNP_INV to every other
  holder for RDO, WR and evictions) and whether the owner's line is
  expected.
* Owner slots (two per host) are assigned in commit order. An entry that
  needs one waits behind every older entry that waits for a slot of the same
  owner.
* An entry on a line waits until every older entry of the line has woken it.
  A host request wakes its successor when its response moves to staging,
  and an eviction when it completes. A woken entry that holds its owner slot
  sends all its snoops in one step into the hosts' lanes.
* Each host has one lane that carries its responses and snoops in first in,
  first out order. A host answers a snoop with the line when it owns the
  line in its cache or has a WB of it in flight that has not answered yet,
  and without data otherwise. The answer reaches its entry in the same
  step and is checked there against the filter state of the commit.
* When its answers are in, an entry writes the owner's line (or poison) and
  then issues its own read or write. Memory completes a command in the step
  it issues. With strict issue every memory command waits until every older
  entry has issued all of its commands, as while capturing. The response
  then waits a step of its own before it moves to staging.
* With ``FATAL`` set, one host may go fatal once, at any point. Its snoops
  pending at that moment count as answered, an entry that expected its line
  writes poison, its lane and cache are lost, its queued requests still
  commit under the DR30 rules, and its responses are dropped. Its walk runs
  once its queue is empty, clears its holder bit in the set and moves a line
  it owns to the victim buffer as a poison victim, in one of its own slots.
* Data is a version per line. Every copy (memory, caches, WBs in flight,
  owner slots, DATA in flight) records only whether it holds the line's
  latest write, which is all that the checks compare. A silent store and
  each WR make a new latest write, and so does a poison write.

.. list-table:: Coherence model options
   :header-rows: 1

   * - Constant
     - Default
     - Meaning
   * - ``HOSTS``, ``LINES``, ``REQUESTS``
     - 2, 2, 2
     - size (cached or uncached requests per host)
   * - ``OWNER_SLOTS``, ``VICTIM_SLOTS``
     - 2, 2
     - owner slots and victim buffer slots per host
   * - ``HOST_RD``
     - 1
     - 0 leaves RD out of the hosts' requests
   * - ``STRICT_ISSUE``
     - 0
     - 1 issues every memory command in commit order
   * - ``FATAL``
     - 0
     - 1 lets one host go fatal once
   * - ``STAGE_AT_ONCE``
     - 0
     - 1 moves a response to staging in the step it is ready
   * - ``WAKE_AT_STAGING``
     - 1
     - 0 wakes the successor at the memory completion of its predecessor
   * - ``ORDERED_LANE``
     - 1
     - 0 lets a host take the messages of its lane in any order
   * - ``SLOTS_IN_COMMIT_ORDER``
     - 1
     - 0 assigns an owner slot when the entry sends its snoops, in any order
       (DR28)
   * - ``ANSWER_BY_FILTER``
     - 1
     - 0 makes hosts answer with data only from an owned copy in the cache,
       and the pool take the data when it comes
   * - ``WR_DROPS_OWNER_DATA``
     - 1
     - 0 makes a WR keep the owner's line and write it after its own data
   * - ``STALE_WB_DROPPED``
     - 1
     - 0 writes the data of a WB by a host that holds no copy in the filter
   * - ``FATAL_NEVER_HOLDER``
     - 1
     - 0 lets a fatal host's RDS and RDO make it a holder (DR30)
   * - ``FATAL_WALK_AFTER_QUEUE``
     - 1
     - 0 starts a fatal host's walk at once (DR30)
   * - ``WB_ANSWERS_ONCE``
     - 1
     - 0 lets a WB in flight answer every snoop of its line with data until
       its CMP
   * - ``POISON_ANY_WRITEBACK``
     - 0
     - 1 extends the check against poison beside a queued WB from the walk
       to every poison write
   * - ``POISON_RECEIVED_ONLY``
     - 0
     - 1 accepts poison only for a line that the fatal host had received as
       owner or was writing back
   * - ``FATAL_OWNER_WAITS``
     - 0
     - 1 adds the change proposed under finding 2 below

.. list-table:: Coherence model properties
   :header-rows: 1

   * - Property
     - Check
   * - a line owned in one host's cache is in no other host's cache
     - invariant
   * - every cached copy holds the line's latest write
     - invariant
   * - a filter line has a holder, and an owned line exactly one
     - invariants
   * - every read returns the latest write
     - assertion at the read
   * - a WB or an owner's line never writes data older than the latest write
     - assertions at the write
   * - DATA and CMP reach a host only for its outstanding request of that
       kind, and an answer only for an outstanding snoop
     - assertions
   * - an owner answers with the line, and a holder that does not own
       without it (the pool's fatal checks)
     - assertions
   * - a line is poisoned only if the filter named a fatal host its owner
       when it went fatal, and a walk victim only once the fatal owner's WB
       of the line has committed
     - assertions at the poison write
   * - no queue, lane, victim buffer, owner slot or tracker entry overflows
     - assertions
   * - every request is answered and every entry completes
     - deadlock detection (a state with no enabled rule)

Every rule but the idle self-loop moves a run forward, because requests are
counted, a store is only made while another copy still holds the latest
write, and each drop and writeback gives up a copy. The state graph has no
other cycle, so a run that cannot finish ends in a state with no enabled
rule. Top-level cover properties make each pass case show that it reaches a
snoop to a host whose WB is in flight, a WB queued behind a commit that took
its line, an eviction of an owned line that waits for its predecessor, and,
where the case allows it, an entry waiting for an owner slot, an answered
entry held by strict issue, a fatal owner's line waiting for its poison and
an entry waiting for a fatal owner's queue.

Four reductions keep the cases within five minutes, and none of them drops
an order that the checks depend on. Memory commands and completion are made
in the step that enables them, because an answered and woken entry holds its
line alone and its commands give the same data in any later step. A host
reads its lane in the step a message arrives, because it can make any of its
own moves before the pool sends the message instead, and the pool's sends,
staging and commits stay free. A host that holds nothing and has nothing in
flight does not go fatal, because its failure then only stops its later
requests, which a host that sends nothing more shows already. With
``STAGE_AT_ONCE`` a response also moves to staging in the step it is ready.
This is used only with the wake at staging and the ordered lane, where a
later move to staging only delays the wake.

The model leaves out the filter pipeline and its forwarding (DR27, in the
filter pipeline model), more ways and sets, more channels, WRM (which writes
the owner's line first, as RDO does), poison carried in data, request and
response credits and the staging depth (a host takes its messages at once),
tracker limits and EVICT_RESERVE, QoS, the capture rule's in-flight test,
capture start, replay and logging (DR31), the coherent extent add and
release and its walk (DR29), the capture and replay start walks,
SNOOP_TIMEOUT, answers against the rule (every host obeys it, so the pool's
fatal checks are assertions), non-coherent extents, the port restart and a
second fatal host. Hosts keep one request per line outstanding, and never
send RD or WR for a line they hold. Answers name their snoop by host and
line, which is unique because at most one entry of a line has snoops out at
a time. With three hosts, two lines and two requests per host the run had not finished
after 400 seconds and 3.5 million states, even with ``STAGE_AT_ONCE`` and
without RD, so the three-host cases use one line or one request per host.
DR28 needs three lines owned by one host when it has two owner slots, and a
three-line run of that fix-off case had not finished after 400 seconds and
5.3 million states, so the case has one owner slot.

Coherence findings
^^^^^^^^^^^^^^^^^^

With every fix in place no error is found. The model found one rule missing
from the plan and two gaps in the DR30 fix.

#. An answer from a WB in flight gives up ownership. After a host has
   answered SNP_DATA from its WB, the filter lists it as a holder that does
   not own, so a second snoop of the line before the WB's CMP (an eviction,
   or an RDO or WR of another host) must be answered without data. Answering
   both with data makes the pool see a holder's answer with data, and the
   host goes fatal (``coherence_wb_answers_twice``, CO-1). The host agents
   and the specification must state that a WB's copy answers one snoop.
#. A line is poisoned while its fatal owner's WB of it is queued. DR30 keeps
   the walk behind the fatal host's queued requests, but another host's
   commit on the line, an eviction of the line, or an entry whose snoop was
   pending at the fatal cycle, writes poison in the meantime, and the WB
   then commits after it and writes nothing (CO-9). The data the host sent
   before its fatal cycle is lost. The model checks a change that closes
   this: an entry that needs a fatal owner's line waits until the fatal
   host's queued requests have committed, a WB of the line among them
   supplies the line from its write-data slot, and poison is written only if
   none does. With that change and the stronger check, the fatal case passes
   (``coherence_fatal_owner_waits``). It can stall a strict channel for as
   long as the fatal host's queue takes to commit.
#. A line is poisoned although the fatal host never received it. An RDO
   committed before the fatal cycle makes the host the owner, and its DATA
   is then dropped, but the filter still names it, so the next commit on the
   line or the walk writes poison over memory that holds the latest write
   (CO-10). No change is proposed, because the pool cannot clear the owner
   out of commit order. The specification must state it as a loss of the
   fatal host, alongside lines that it really did hold.

Removing a fix gives the following results.

* With the wake at memory completion instead of staging, a snoop reaches the
  previous owner ahead of its own DATA, so it answers without data and the
  pool makes a compliant host fatal (CO-2). A lane that lets a snoop pass a
  response does the same (CO-3).
* With owner slots assigned when snoops are sent (DR28), a younger entry
  takes the owner's slot and is answered, strict issue holds it behind an
  older entry that waits for that slot, and the channel stops with every
  snoop answered (CO-4).
* With answers by cache state, an owner whose line is in a WB answers
  without data, and the read that follows returns stale memory (CO-5).
  Replay would also differ, because the pool's commands would then depend on
  when the WB was sent.
* A WR that keeps the owner's line and writes it after its own data leaves
  memory older than the WR (CO-6). A stale WB that is written does the same
  (CO-7).
* A fatal host made owner by its own queued RDO (DR30) gets a line it never
  held poisoned by the next commit on the line (CO-8). A walk that does not
  wait for the queue poisons a line whose WB is still queued (CO-11).

Decisions taken in the coherence model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The plan does not state the following rules. The specification must state
them, and the RTL must follow them or the model must be changed with it.

* An RDS or RDO by the line's owner is not snooped, reads memory and leaves
  the filter unchanged, so the line stays owned by that host. A host must
  write an owned line back before it asks for it again. The model's hosts
  never do.
* An RDO by a shared holder snoops every other holder, reads memory and
  answers DATA. There is no upgrade without data. A SNP_INV that reaches the
  holder first, from an older commit, removes its copy, and the host answers
  without data.
* A WB by a holder that no longer owns the line (it answered SNP_DATA from
  that WB) acts as its EVC. The holder is removed, nothing is written and
  CMP is returned, because the line reached memory with the answer.
* An EVC by the owner removes it and writes nothing. A host must use WB for
  a line it owns.
* A WB or EVC is judged by the filter state at its own commit, after every
  older commit of its line. A WB whose host lost ownership to such a commit
  acts as its EVC, or as a stale WB if the host holds nothing. A host with a
  WB in flight answers the first snoop of the line with that WB's line
  (finding 1).
* A snoop that reaches a host while its own request of that line is
  outstanding concerns a commit older than that request, because every
  older response of the line reaches the host first. The host answers by
  its cache alone.
* Every entry of a coherent line, also one without a memory command (a
  stale WB, an EVC, an eviction without owner), completes only after it has
  been woken, so chain wakes stay in commit order. An eviction wakes its
  successor when its last write completes, or when its last answer arrives
  if it writes nothing.
* An entry sends its snoops together, once it is woken and holds its owner
  slot. A WR takes no owner slot. Its owner is still snooped with SNP_INV
  and answers with the line, which is dropped on arrival.
* An owner slot is freed when the owner's line is written to memory.
* An eviction sends SNP_INV to every holder, the host whose slot holds the
  victim included.
* A request that hits a line in the victim buffer updates it there. The
  line does not return to the set, and its eviction takes the holders it
  has at its own commit. A set line left without holders frees its way.
* The arbiter holds every head of a host on a coherent extent while both of
  its victim slots are taken, not only RDS and RDO.
* A fatal host's walk puts its owned line in one of the fatal host's own
  victim slots and waits while both are taken. A WB by a fatal host that no
  longer owns the line does nothing, like its EVC.
* A host never sends RD, WR or WRM for a line it holds, because WR and WRM
  leave no host copy, its own included.

Coherence model runs
^^^^^^^^^^^^^^^^^^^^

The figures below are from one run of ``model/run_models.sh`` with
``MODEL_ONLY='^coherence'``, ``MODEL_THREADS=1`` and ``MODEL_JOBS=2``, with
Rumur 2025.02.02, on an eight-core machine under a load average of
about five. Each verifier ran on one thread. The whole run took 18 minutes,
of which compiling the generated C took about eight. The time is the
verifier's own and varies with the load, and a run under a load average of
about six took up to a quarter longer.

.. list-table:: Coherence model runs
   :header-rows: 1

   * - Case
     - Options
     - Result
     - States
     - Time (s)
   * - ``coherence_live``
     - design
     - no error
     - 859,376
     - 63
   * - ``coherence_strict``
     - ``STRICT_ISSUE=1``
     - no error
     - 934,506
     - 76
   * - ``coherence_strict_one_slot``
     - ``STRICT_ISSUE=1 OWNER_SLOTS=1``
     - no error
     - 909,542
     - 69
   * - ``coherence_fatal``
     - ``FATAL=1 STAGE_AT_ONCE=1``
     - no error
     - 939,575
     - 89
   * - ``coherence_fatal_strict``
     - ``FATAL=1 STRICT_ISSUE=1 OWNER_SLOTS=1 HOST_RD=0 STAGE_AT_ONCE=1``
     - no error
     - 1,330,722
     - 113
   * - ``coherence_three_hosts``
     - ``HOSTS=3 LINES=1 REQUESTS=3``
     - no error
     - 108,501
     - 7
   * - ``coherence_three_hosts_two_lines``
     - ``HOSTS=3 REQUESTS=1``
     - no error
     - 40,304
     - 4
   * - ``coherence_three_hosts_fatal``
     - ``HOSTS=3 REQUESTS=1 FATAL=1``
     - no error
     - 281,525
     - 28
   * - ``coherence_wake_at_memory``
     - ``WAKE_AT_STAGING=0``
     - owner's snoop answer without data (CO-2)
     - 1,238
     - 0
   * - ``coherence_unordered_lane``
     - ``ORDERED_LANE=0``
     - owner's snoop answer without data (CO-3)
     - 6,867
     - 0
   * - ``coherence_slots_at_snoop``
     - ``STRICT_ISSUE=1 OWNER_SLOTS=1 SLOTS_IN_COMMIT_ORDER=0``
     - deadlock (CO-4)
     - 411,851
     - 25
   * - ``coherence_answer_by_cache``
     - ``ANSWER_BY_FILTER=0``
     - read does not return the latest write (CO-5)
     - 15,036
     - 0
   * - ``coherence_wr_keeps_owner_data``
     - ``WR_DROPS_OWNER_DATA=0``
     - owner's line older than the latest write (CO-6)
     - 4,635
     - 0
   * - ``coherence_stale_wb_written``
     - ``STALE_WB_DROPPED=0``
     - writeback older than the latest write (CO-7)
     - 39,197
     - 2
   * - ``coherence_wb_answers_twice``
     - ``WB_ANSWERS_ONCE=0``
     - holder's snoop answer with data (CO-1)
     - 95,436
     - 5
   * - ``coherence_fatal_made_holder``
     - ``FATAL=1 FATAL_NEVER_HOLDER=0``
     - line poisoned that no fatal host owned (CO-8)
     - 5,275
     - 0
   * - ``coherence_fatal_walk_first``
     - ``FATAL=1 FATAL_WALK_AFTER_QUEUE=0``
     - line poisoned while its owner's writeback is queued (CO-11)
     - 25,507
     - 1
   * - ``coherence_fatal_poison_beside_wb``
     - ``FATAL=1 POISON_ANY_WRITEBACK=1``, finding
     - line poisoned while its owner's writeback is queued (CO-9)
     - 14,556
     - 1
   * - ``coherence_fatal_poison_unreceived``
     - ``FATAL=1 POISON_RECEIVED_ONLY=1``, finding
     - line poisoned that no fatal host owned (CO-10)
     - 5,548
     - 0
   * - ``coherence_fatal_owner_waits``
     - ``FATAL=1 POISON_ANY_WRITEBACK=1 FATAL_OWNER_WAITS=1 STAGE_AT_ONCE=1``
     - no error
     - 1,082,902
     - 103

The two cases marked as findings check properties that the plan does not
meet, and are expected to find their counterexample until the plan changes.

Coherence counterexamples as directed tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Hosts A and B are any two hosts, and X and Y are lines of one coherent
extent on one channel. Where a test needs a victim, X and Y map to one
filter set whose other ways hold lines cached by a third host, so that a
miss on one of them evicts the other. Commit order is the order of the
grants, and the tests place it by holding the other host's requests back at
the port. To hold a response out of staging, a host withholds its response
credits until its (channel, host) staging FIFO is full. Every test runs
with host agents that obey the answer rule and with the reference model
checking ownership and data at every answer and response, and must end with
no fatal host unless it makes one fatal itself.

CO-1, two snoops against one WB in flight (finding 1)
   A's RDO(X) commits, then B's RDS(X). A receives DATA and sends WB(X)
   before B's SNP_DATA reaches it, and answers it from the WB with the line.
   B receives DATA and sends RDO(X), which commits before A's WB. A answers
   its SNP_INV without data, because the WB has answered once. A must not go
   fatal, B must own X with A's data, and A's WB must end with CMP and no
   memory write. The test must also place an eviction of X in place of B's
   RDO.

CO-2, wake at memory completion
   A's RDO(X) commits, then B's RDS(X). A's DATA is held out of staging.
   Without the wake at staging, B's entry is woken by A's R and sends
   SNP_DATA to A, which has no copy yet and answers without data, and the
   pool makes A fatal. The design must send B's snoop only after A's DATA
   has entered staging, and A must answer with the line.

CO-3, a snoop passing a response in the lane
   As CO-2, with A's DATA in staging before B's snoop. The port must deliver
   A's DATA before the snoop, and A's agent must see them in that order.

CO-4, owner slots taken out of commit order (DR28)
   A sends RDO(X) then RDO(Y), and B sends RDS(Y) then RDO(X). The grants
   are A's RDO(X), A's RDO(Y), which evicts X owned by A, B's RDS(Y), B's
   RDO(X), which hits X in the victim buffer, then the eviction of X. Strict
   issue holds, and A has one owner slot. When A's DATA(X) reaches staging,
   B's RDO(X) is woken first. With slots taken at the snoop, it takes A's
   slot, and B's RDS(Y), woken after A's DATA(Y), waits for it while strict
   issue holds B's RDO(X) behind it. With two slots, the top-level test
   needs three lines owned by A: A owns Y and Z, A's RDO(X) is held out of
   staging, and B's RDS(X), RDS(Y) and RDS(Z) commit in that order while
   capturing. The channel must complete all of them in commit order.

CO-5, answer by cache state
   A's RDO(X) commits, then B's RDS(X). A receives DATA, stores and sends
   WB(X) before B's SNP_DATA reaches it. A must answer with the line from its
   WB, and B's DATA must carry A's store. Without the rule, A answers
   without data and B reads stale memory.

CO-6, WR keeping the owner's line
   B's RDO(X) commits, then A's WR(X). B answers the SNP_INV with the line.
   The only memory write of the WR must be A's data, and a read of X after
   the WR's CMP must return it.

CO-7, stale WB
   B's RDO(X) commits, then A's WR(X), then B's WB(X), sent after B's DATA.
   B answers the WR's SNP_INV from its WB. The WB must then commit with no
   memory write and return CMP, and a read of X after both must return A's
   data.

CO-8, fatal host made owner by its own RDO (DR30)
   A's RDO(X) is queued when A's link falls, and B's RDS(X) commits after
   it. A's RDO must act as RD, B's DATA must carry the latest write without
   poison, and no write with WUSER poison may reach X.

CO-9, poison beside a queued WB (finding 2)
   A owns X after its RDO and sends WB(X). A's link falls while the WB is
   queued, and B's RDS(X) is granted before it. The plan gives B poisoned
   DATA and drops A's WB. With the proposed change B's entry waits for A's
   queue and B's DATA carries A's line. The test must also place the fall
   after B's SNP_DATA has been sent and before A answers.

CO-10, poison for a line never received (finding 3)
   A's RDO(X) commits and A's link falls before its DATA leaves the port.
   B's RDS(X) then commits. The plan writes poison and B receives poisoned
   DATA, although memory held the latest write. The test records this as
   the specified loss.

CO-11, walk ahead of the fatal host's queue (DR30)
   A owns X after its RDO, sends WB(X), and its link falls while the WB is
   queued. The walk must wait until the WB has committed, so X is written
   with A's line and never poisoned, and a later read of X by B must return
   A's data.

Filter model
~~~~~~~~~~~~

The filter model (``model/edg_filter.m``) steps one channel's snoop filter
unit cycle by cycle, before its RTL is written. It holds the set array
behind its RAM with the per-set replacement pointer, the victim buffer with
its slots, reservations and age order, the three pipeline stages, the
eviction requester and the walk. The channel has one set, and every line of
the model maps to it. One rule firing is one clock cycle, in which at most
one op enters F1: a coherent commit of any host, opcode and line, an
eviction commit, a walk step, or none. A walk starts, and a host fails,
between two cycles. The cycle proceeds as follows, for an op that enters F1
in cycle n.

#. F1, cycle n. The set of the op's line is read from the RAM, and the line
   is compared with every valid victim-buffer slot, both as they stand
   before the writes of cycle n. A RAM read of a set written in the same
   cycle returns the old data. An RDS or RDO commit reserves the
   lowest-numbered free slot of its host at its grant, and a walk step
   reserves a free slot that it may use. An eviction commit takes the
   oldest victim not yet taken.
#. F2, cycle n+1. The set word is the RAM data, replaced by the word
   written in cycle n if there was one, and by the word of the op in F3 if
   there is one. The victim-buffer entry is read in F2 from the slot that
   hit in F1, and the hit is dropped if that slot is free by then. F2 adds a
   hit on the slot inserted in cycle n, by comparing its line with the op's
   line, and on the slot that the op in F3 inserts. It takes the holders
   that the op in F3 writes into the hit slot, drops the hit if that op
   frees the slot, and applies the clear of a fatal walk step in F3. The
   ways are then matched and the outcome is computed on the way, on the
   buffer entry, or on an absent line, which is placed in the set if the
   outcome leaves it a holder.
#. F3, cycle n+2. The set word is written back, the victim-buffer change is
   made (an insert into the reserved slot, a holder update or a free), a
   fatal walk step clears its host in every slot, a reservation that took
   no victim is released, and the plan goes to the tracker.

Every op writes its set word back in F3, changed or not, so every op,
including one that changes nothing, needs the forwarding. The model takes
the RAM's current contents for the word written in cycle n, which is the
write register in the RTL.

A walk step takes at most one victim, the lowest-numbered way that
qualifies, and counts in F2 the further ways that qualify. The next step
reads the same set again if the count is not zero, and the next set
otherwise. The count is known in F2, so walk steps enter F1 at most every
second cycle. The qualifying ways are every valid way for a capture or
replay start, the lines of the extent for a release, and the lines owned by
the failed host for a fatal walk. A fatal walk step also removes the host
from every other way of the set, invalidating a way left without holders,
and from every victim-buffer slot, where a line it owned becomes a poisoned
line without holders. A walk step leaves the pointer as it is, and the
pointer of a set with no valid way reads as way 0.

The model's inputs are free in every cycle, within the rules that the
arbiter and the rest of the block keep:

* RDS and RDO of a host are granted only while it has a free slot. Other
  opcodes never make a victim, reserve nothing and are never held.
* While capturing, no coherent commit is granted from the walk's start
  until the walk has ended and the victim buffer is empty.
* While an extent is being released, its lines take only WB and EVC. The
  release walk starts when no other commit to the extent is in the
  pipeline, which the release drain guarantees.
* A failed host commits nothing after its failure. Its walk starts at once,
  and the port restarts as soon as the walk's last step has left F3, the
  earliest that the restart rule allows.
* Walks do not overlap.

The model checks each op at F3 against two references kept in its state. A
sequential filter applies the same op, one at a time in commit order, to a
set and an ordered victim list of its own, with the same rules of outcome,
placement and walk. The host copies record what each host can hold, from
the commands it receives (an SNP_INV drops a copy, an SNP_DATA leaves the
owner a shared copy, a failed host keeps nothing but the lost data of a
line it owned, which becomes a lost line at its restart). The copies are
written from the hosts' side and share no code with the filter's outcome.

.. list-table:: Filter model properties
   :header-rows: 1

   * - Property
     - Kind
   * - the plan (snoop per host, owner whose answer carries data, poison
       write, writeback landing) equals the sequential filter's
     - assertion at F3
   * - the set and the victim buffer as written equal the sequential
       filter's, the victim order and each victim's maker included
     - assertion at F3
   * - the owner of the line is named whenever the request needs its line,
       every other copy is invalidated by RDO, WR, WRM and evictions, no
       request snoops its own host, and an answer with data is expected
       only from the owner
     - assertions at F3, against the host copies
   * - a read or eviction of a lost line writes poison first, and poison is
       written only over a lost line
     - assertions at F3, against the host copies
   * - a writeback lands exactly when its host owns the line
     - assertion at F3, against the host copies
   * - a line is at most once in the set and the buffer, an owned line has
       one holder, a set way has a holder, a poisoned line has none, the
       victim order holds every victim once, and no slot is full and
       reserved at once
     - assertions after every change of the stored filter
   * - every copy is listed in the filter, every listed holder of a live host
       holds a copy, the filter's owner owns the line, an owned line is
       owned in the filter or poisoned after its owner's walk, a lost line
       is poisoned, and a poisoned line is lost or owned by a failed host
     - assertions after every change of the stored filter
   * - a host's victim goes into a free slot of its own, evictions leave in
       victim order, and every reservation belongs to an op in F2 or F3
     - assertions and invariant
   * - a host is held only while all its slots hold its own victims or
       reservations, or walk victims
     - invariant
   * - a release completes with no line of the extent in the filter, and
       coherent commits resume after a capture or replay start with an
       empty set
     - assertions
   * - from every reachable state, a state with an empty pipeline, an empty
       victim buffer and no walk, release or capture in progress can be
       reached (every victim is evicted, every walk finishes, no deadlock)
     - liveness, with stuttering deadlock detection

Cover properties make the passing cases reach a request in F2 to the line
whose victim insert or eviction is in F3 and a host held by its slots
(cases with more lines than ways), a walk paused for a slot (walk cases)
and a walk step that finds a second line in its set (capture and fatal
cases with two ways). Each cover holds trivially in a case that cannot
reach it, and a cover that is not reached is an error of the run.

.. list-table:: Filter model options
   :header-rows: 1

   * - Constant
     - Default
     - Meaning
   * - ``HOSTS``, ``LINES``, ``WAYS``, ``SLOTS``
     - 2, 2, 1, 2
     - hosts, lines of the one set, ways, and victim-buffer slots per host
   * - ``WALK``
     - 0
     - 1 adds extent releases, 2 one host failure, 3 capture or replay
       starts
   * - ``SET_FORWARD_F3``
     - 1
     - 0 removes the forwarding of the set word of the op in F3
   * - ``SET_FORWARD_WRITE``
     - 1
     - 0 removes the forwarding of the set word written in the F1 cycle, so
       F2 uses the RAM's old data
   * - ``BUFFER_INSERT_F3``
     - 1
     - 0 removes the hit on the slot that the op in F3 inserts (DR27, n+1)
   * - ``BUFFER_INSERT_WRITE``
     - 1
     - 0 removes the hit on the slot inserted in the F1 cycle (DR27, n+2)
   * - ``BUFFER_FREE_F3``
     - 1
     - 0 keeps a hit on the slot that an eviction in F3 frees (DR27,
       eviction then request)
   * - ``BUFFER_UPDATE_F3``
     - 1
     - 0 removes the forwarding of the holder update and the fatal clear of
       the op in F3, into commits and evictions
   * - ``RESERVE_AT_GRANT``
     - 1
     - 0 takes a slot when the victim is made in F2, and holds a host only
       while both its slots hold victims
   * - ``HOST_SLOTS``
     - 1
     - 0 makes the slots one pool, and holds every host while the pool is
       full (DR32)
   * - ``WALK_PAUSE``
     - 1
     - 0 lets a walk step go without a free slot
   * - ``WALK_REPEAT``
     - 1
     - 0 moves the walk to the next set after one step
   * - ``WALK_CLEARS_BUFFER``
     - 1
     - 0 leaves the victim buffer out of a fatal walk
   * - ``POISON_BY_READER``
     - 1
     - 0 leaves the poison of a lost line to its eviction, so a read
       committed before it does not write it

The one-way case has two hosts and two lines, the smallest size at which a
miss makes a victim and two hosts' requests collide on it. The two-way
cases have one host and three lines. With two hosts, three lines and two
ways, and only RDS, RDO and EVC offered, the model had not finished after
four minutes on one thread, with 450,000 states explored and 212,000 still
queued. The free-way choice, the pointer and the walk's second step in a
set are therefore checked with one host, and snoops between hosts only
with one way. The walk cases have one slot per host, the smallest buffer
that a walk can fill. With two slots per host and two lines a walk never
pauses, and the release case took 195 seconds. WR and WRM act alike in the filter except on a
poisoned line, so the fatal cases offer WRM and the others WR. A host fails
once in a run, with its queues empty, so that its last commits are those in
the pipeline. The two-host fatal case took 209 seconds before these two cuts.

The model leaves out the arbiter's choice among requesters (any enabled op
may enter in any cycle, which admits every priority between eviction
commits, walk steps and host commits), the tracker, the hazard unit, the
snoops and their answers, the owner slots, log records and sequence
numbers, the set index and its compares (one set), the clear of the array
after reset (the model starts empty), a failure with requests still queued
and a port that stays down after its walk, two walks at once, and extents
of more than one line. The hold sees the slots at the start of the cycle,
so a slot released in F3 can be reserved in the next cycle. A registered
hold one cycle later only removes grants.

Findings of the filter model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With every fix in place no case finds an error. Removing a fix gives the
following results, each written out as a directed test in
`Filter counterexamples as directed tests`_.

* Without the forwarding of the set word from F3, or from the write of the
  F1 cycle, a commit one or two cycles behind a commit of the same set
  writes back the old word and erases the line the first one placed. An RD
  that changes nothing is enough.
* Without the victim-buffer insert forwarding from F3 or from the write of
  the F1 cycle (DR27), a request one or two cycles behind the miss that
  made its line a victim finds the line nowhere. A WR then sends no
  SNP_INV, and the old holder keeps a copy after the write.
* Without the free forwarding (DR27), a request one cycle behind the
  eviction of its line still sees the victim. A WR snoops the holder a
  second time, and an RDO writes its ownership into the freed slot, where
  it is lost.
* Without the holder-update forwarding, a request one cycle behind a WR
  that emptied a victim writes the old holders back.
* With the slot taken when the victim is made instead of at the grant
  (DR32), a host's third miss in three cycles finds both its slots taken,
  because the hold saw only victims already made.
* With one pool of slots (DR32), one host's victims and reservations fill
  the pool, and the other host is held with only one slot of its own in
  use.
* A walk step without a free slot makes a victim that has no slot.
* A walk that takes one line of a set and moves on leaves the set's other
  lines, so a capture would start with lines in the filter.
* A fatal walk that clears the set but not the victim buffer leaves the
  failed host as a holder of a victim, so the restarted port is named for a
  line it does not hold, and a line it owned would not be poisoned.
* When the poison of a lost line is left to its eviction, a read committed
  between the walk and the eviction reads stale memory without poison. The
  first commit that reads a poisoned victim must write the poison.

The model also settles these points, which the section Coherent sharing of
the Edgerton-PMC architecture leaves open or states otherwise:

* A walk of one set per cycle cannot be kept. A set can hold
  several lines for the walk, the victim buffer takes one victim per
  lookup, and whether the walk must read a set again is known only in F2.
  The walk therefore takes at least two cycles per set and one more step
  for each further victim in a set, and pauses while it has no free slot.
* Only RDS and RDO reserve a slot and are held on the slots. Holding WB and
  EVC would delay the commits that empty lines.
* A reservation is released at F3, so a slot reserved by the grant in F1
  in cycle n can be reserved again from cycle n+3. One host alone therefore
  gets at most two RDS or RDO commits in three cycles on a channel, even
  when every one hits, and at most one every other cycle when the slot is
  judged at the arbiter's pick, one cycle before F1. The channel still
  commits one line per cycle when other hosts fill the gaps, but one host
  on the small build's one channel stays below its port ceiling of about
  0.9 lines per cycle. Releasing an unused reservation at the end of F2,
  where the victim is known, shortens the slot's hold by one cycle. A
  variant of the model that does so passes the one-way, two-way, release
  and fatal cases. The model releases at F3, as the architecture states.
* A release walk may take any host's free slot, so it can hold a host
  whose slots hold its victims until they are evicted. A fatal walk takes
  only the failed host's own slots.

The figures below are from one run of ``model/run_models.sh`` with
``MODEL_ONLY='^filter'``, ``MODEL_JOBS=2`` and ``MODEL_THREADS=1``, with
Rumur 2025.02.02 on a machine of eight cores shared with other jobs, at a
load average of about 6. The filter cases took 1,355 seconds, most of it
compiling the generated C. The time is the verifier's own and varies with
the load. At a load average of about 30 the one-way case took about twice
as long.

.. list-table:: Filter model runs
   :header-rows: 1

   * - Case
     - Options
     - Result
     - States
     - Time (s)
   * - ``filter_one_way``
     - design
     - no error
     - 80,636
     - 110
   * - ``filter_two_ways``
     - ``HOSTS=1 LINES=3 WAYS=2``
     - no error
     - 58,510
     - 56
   * - ``filter_release``
     - ``WALK=1 SLOTS=1``
     - no error
     - 83,628
     - 75
   * - ``filter_release_two_ways``
     - ``WALK=1 HOSTS=1 LINES=3 WAYS=2 SLOTS=1``
     - no error
     - 65,990
     - 42
   * - ``filter_fatal``
     - ``WALK=2 SLOTS=1``
     - no error
     - 109,515
     - 82
   * - ``filter_fatal_two_ways``
     - ``WALK=2 HOSTS=1 LINES=3 WAYS=2 SLOTS=1``
     - no error
     - 54,350
     - 26
   * - ``filter_capture``
     - ``WALK=3 WAYS=2 SLOTS=1``
     - no error
     - 44,518
     - 25
   * - ``filter_capture_two_ways``
     - ``WALK=3 HOSTS=1 LINES=3 WAYS=2 SLOTS=1``
     - no error
     - 36,038
     - 16
   * - ``filter_no_set_forward_f3``
     - ``SET_FORWARD_F3=0``
     - state differs from the reference (FL-1)
     - 1,874
     - 0
   * - ``filter_no_set_forward_write``
     - ``SET_FORWARD_WRITE=0``
     - state differs from the reference (FL-2)
     - 12,870
     - 1
   * - ``filter_dr27_insert_n1``
     - ``BUFFER_INSERT_F3=0``
     - copy left after an exclusive commit (FL-3)
     - 10,128
     - 1
   * - ``filter_dr27_insert_n2``
     - ``BUFFER_INSERT_WRITE=0``
     - copy left after an exclusive commit (FL-4)
     - 40,537
     - 6
   * - ``filter_dr27_free``
     - ``BUFFER_FREE_F3=0``
     - plan differs from the reference (FL-5)
     - 91,289
     - 43
   * - ``filter_no_update_forward``
     - ``BUFFER_UPDATE_F3=0``
     - state differs from the reference (FL-6)
     - 49,169
     - 7
   * - ``filter_reserve_at_victim``
     - ``RESERVE_AT_GRANT=0 LINES=3 SLOTS=1``
     - victim buffer slot overflow (FL-7)
     - 1,806
     - 0
   * - ``filter_shared_slots``
     - ``HOST_SLOTS=0 LINES=3``
     - host held while its own slot is free (FL-8)
     - 105,895
     - 11
   * - ``filter_walk_no_pause``
     - ``WALK_PAUSE=0 WALK=1 SLOTS=1``
     - victim buffer slot overflow (FL-9)
     - 29,751
     - 7
   * - ``filter_walk_once``
     - ``WALK_REPEAT=0 WALK=3 WAYS=2 SLOTS=1``
     - hosts start with lines in the filter (FL-10)
     - 43,845
     - 12
   * - ``filter_walk_keeps_buffer``
     - ``WALK_CLEARS_BUFFER=0 WALK=2 SLOTS=1``
     - filter names a holder that holds nothing (FL-11)
     - 36,396
     - 7
   * - ``filter_poison_at_eviction``
     - ``POISON_BY_READER=0 WALK=2 SLOTS=1``
     - lost line read without poison (FL-12)
     - 75,396
     - 17

Decisions taken in the filter model
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The following rules are not stated elsewhere in this specification and were
fixed to write the model. The RTL must follow them or the model must be
changed with it.

* F2 forwards from two ops, the one in F3 and the one that left F3 in the
  op's F1 cycle, whose write met the op's RAM read. It takes the whole set
  word from the younger of the two that wrote the op's set. It reads the
  victim-buffer slot that hit in F1 from the buffer in F2, not from a copy
  made in F1, so a holder update or free of the older op is seen there, and
  it compares its line with the lines of the two ops' inserts.
* A new line takes the lowest-numbered free way. In a full set it takes the
  way that the pointer names, whose line becomes a victim. The pointer
  moves to the next way whenever a line is placed in the way it names, and
  a hit leaves it where it is. In a set with no valid way it reads as way 0.
  It is part of the set word, so it is read, forwarded and written with the
  ways.
* A commit that hits a line in the victim buffer applies its outcome there,
  and the line stays in the buffer until its eviction commit, even without
  holders. An eviction of a line without holders sends no snoop and writes
  nothing, unless the line is poisoned.
* An eviction commit takes the holders that the commits ahead of it leave,
  and removes the line at its F3. A commit behind it finds the line absent
  and places it in the set again without snoops. The hazard unit orders the
  two, eviction first, so the eviction's snoops and writeback come before
  the new commit's access.
* A reservation takes the lowest-numbered free slot of the host's own two
  at the grant, and is released at F3 unless the op placed a victim there.
  The arbiter holds a host's RDS and RDO heads while neither of its slots
  is free, counting the grant of the previous cycle.
* Victims leave in the order they were made. The eviction requester offers
  the oldest victim not already taken, and the slot stays full until that
  eviction's F3.
* The walk and coherent commits share the lookup slot. An eviction commit
  goes first, then a walk step that may go, then coherent commits. A walk
  step that finds nothing to do in a set still takes its cycle. While the
  walk runs, coherent commits get at least every second cycle.
* The walk cannot miss a line that a commit moves, because its victims,
  clears and counts are formed in F2 on the forwarded set. A line that a
  commit takes out of the set is a victim already, and no commit can bring
  a qualifying line into a set the walk has passed. Releasing extents take
  only WB and EVC, a failed host's commits never make it a holder, and
  coherent commits are held during a capture or replay start.
* Until its walk starts, the filter does not know that a host has failed.
  Plans name it as usual, and the tracker applies the rules for a failed
  host. A line it owned is then written with poison instead of its data.
* A commit that reads a poisoned victim (RDS, RD, RDO, WRM) writes the
  poison before its own access and clears the mark. A WR clears it without
  writing it.
* The filter array must be cleared after reset, every way invalid and every
  pointer at way 0, before the first coherent commit, because RAM contents
  are not reset.

Filter counterexamples as directed tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These tests are for the filter unit's own testbench, which drives the
registered grant and the walk start directly and grants an eviction only
where a test says so. A commit at cycle n means that its grant is in F1 in
cycle n, and its plan reaches the tracker in cycle n+2. Hosts A and B are
any two hosts, and X, Y and Z are channel lines of one set. The model's set
has one way. Where a test needs a full set whose pointer names X's way, the
bench first places X by B's RDS in an empty set and then fills the other
ways with A's RDS of lines that the test does not use, so that the pointer
has come round to X's way. Each test ends with the evictions of every
victim, whose plans must name exactly the holders, owner and poison the
test expects, and is run a second time with a commit of another set in
every idle cycle, which must not change any plan.

FL-1, a commit one cycle behind a commit of its set (set forwarding from F3)
   The set starts empty. B's RDS of X at cycle 1 places X, and A's RD of X
   at cycle 2 must leave X shared by B, so that A's RDO of X at cycle 6
   sends SNP_INV to B. Without the forwarding the RD writes back the set as
   read in cycle 2, without X.

FL-2, a commit two cycles behind a commit of its set (RAM old data)
   As FL-1, with no grant at cycle 2 and A's RD of X at cycle 3, whose read
   meets the write of B's RDS.

FL-3, a request to a victim one cycle behind the miss that made it (DR27)
   The set is full and its pointer names X's way, with X shared by B. A's
   RDS of Y at cycle 1 makes X a victim in one of A's slots, and A's WR of X
   at cycle 2 must send SNP_INV to B and leave X in the victim buffer
   without holders. Without the forwarding the WR finds X nowhere and sends
   no snoop. Run again with X owned by B and an RDS of X by A at cycle 2,
   whose plan must send SNP_DATA to B and name B as owner. The model's trace
   also has B's RDS of X one cycle before A's miss, at cycle 0.

FL-4, a request to a victim two cycles behind the miss that made it (DR27)
   As FL-3, with no grant at cycle 2 and the WR at cycle 3.

FL-5, a request one cycle behind the eviction of its line (DR27)
   As FL-3 up to cycle 1, then the eviction of X at cycle 4, the first cycle
   in which X can be taken, and A's WR of X at cycle 5. The WR must send no
   snoop, because the eviction invalidated B. Run again with A's RDO of X at
   cycle 5, which must place X in the set owned by A, so that B's RDS of X
   at cycle 9 sends SNP_DATA to A. Without the forwarding the RDO writes
   into the freed slot and A's ownership is lost.

FL-6, a request one cycle behind a holder update of a victim
   As FL-3, followed by A's RD of X at cycle 3. The eviction of X must then
   send no snoop. Without the forwarding the RD writes B back as a holder.

FL-7, three misses of one host in three cycles (slot reserved at grant, DR32)
   The set is full of lines that B does not use. B's RDS of three lines of
   the set that are not in it come at cycles 1, 2 and 3. The first two must
   each make a victim in one of B's slots, and the third must be held until
   the bench has granted one of those evictions and it has left F3. No slot
   of A may take B's victims. In the model's trace, with one slot per host
   and one way, B's RDS of X, Y and Z come at cycles 1, 2 and 3, and the
   third victim finds B's slot taken by the second.

FL-8, one host's misses beside another host's hits (per-host slots, DR32)
   A sends an RDS of a new line of the full set in every cycle in which it
   is not held, and the bench grants no eviction, so A's two slots fill and
   A is held. B sends RDS of a line in the set and of a line in the victim
   buffer all the while. B must be granted whenever one of its slots is
   free, which is two grants in every three cycles, and its plans must be
   the same as with A idle. The model's trace, with one pool of slots, is
   B's RDS of X at cycle 1, A's RDS of Y and Z at cycles 2 and 3, A's RDS of
   X at cycle 4 and B's RDS of Y at cycle 5, after which B is held with one
   slot of its own in use.

FL-9, a walk step with no free slot (walk pause)
   Every slot holds a victim, and the bench grants no eviction. A release
   walk of an extent whose line Y is in the set must take no step. When the
   bench then grants one eviction, the walk must take Y into the freed slot
   and finish. In the model's trace, with one slot per host, B's RDS of X at
   cycle 1 and A's RDS of Y at cycle 2 make X a victim in A's slot, B's RDS
   of X at cycle 4 reserves B's slot, and the release of Y's extent starts
   after cycle 4.

FL-10, a set with two lines for the walk (walk reads a set again)
   B's RDS of X at cycle 1 and A's RDS of Y at cycle 3 place two lines in a
   set, and a capture starts after cycle 3. The walk must make both X and Y
   victims, the bench grants both evictions, and the walk may report done
   only with every way of the set invalid. Run
   again with every way of the set full.

FL-11, a failed host holding a victim (walk clears the buffer, DR30)
   The set is full and its pointer names X's way, with X shared by B. A's
   RDS of Y at cycle 1 makes X a victim with holder B. B fails after cycle
   1, and its walk's first step is at cycle 2. After B's port restarts, the
   eviction of X must send no snoop. Run again with X owned by B, when the
   eviction must write poison and snoop nobody.

FL-12, a read of a lost line before its poison eviction
   B's RDO of X at cycle 1 places X. B fails after cycle 3, and its walk's
   step at cycle 4 makes X a poisoned victim. A's RD of X at cycle 5 must
   write poison to X before its read, so that A's data carries poison, and
   the eviction of X must then write nothing. Without the rule the read
   returns stale memory. Run again with A's RDS, RDO and WRM of X in place
   of the RD.
