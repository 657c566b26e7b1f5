=========
Test plan
=========

The top-level testbench drives ``edg_top`` with one host agent per port, one
AXI4 memory model per channel and an APB driver, and checks every memory
command and every response against the C reference model. Every run starts
from a random state of the design with the bound checkers compiled in. The
runs are listed in ``dv/tests/list.txt`` with their build, seed and cycle
limit, and ``make test`` runs them after the unit benches.

Top-level tests
===============

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Builds
     - What it checks
   * - smoke_all_ops
     - both
     - every opcode from every host through every channel
   * - same_line_same_cycle
     - both
     - two hosts writing one line in the same cycle, memory order against the model
   * - read_after_other_write
     - both
     - a read of a line after another host's write to it
   * - masked_writes_one_line
     - both
     - masked writes of several hosts to one line, applied in commit order
   * - hazard_timing_top
     - both
     - same-line requests sent at offsets around a predecessor's completion (DR1, DR2)
   * - extent_release_drain
     - both
     - a release in mid-traffic with a delayed request to the released extent while the host's traffic elsewhere completes (DR5)
   * - release_race
     - both
     - requests sent at every offset from 8 cycles before to 8 after a release command, the extent then granted to another host (DR11)
   * - reset_clear_random_ram
     - both
     - accesses to unmapped extents from random map contents after reset, adds that succeed (DR6)
   * - extent_commands, extent_refusal_order
     - both
     - command codes that do nothing, every refusal status, a command while another is busy, refusal order
   * - saturate_one_channel
     - both
     - one host at full link rate to one channel, with the queue overflow assertions (DR3)
   * - credit_shares
     - both
     - credits of each kind within their own share and allowance (DR16)
   * - fatal_each_cause
     - both
     - each fatal condition under traffic while the other hosts keep their service, then restart
   * - link_down_during_clear
     - both
     - link-up falling during the map clear makes the host fatal
   * - response_timeout
     - both
     - a host withholding response credits goes fatal and another host's release still completes (DR15)
   * - restart_credits
     - both
     - credits start from zero on both sides after a restart and after reset, old credits are void (DR14)
   * - reset_mid_traffic
     - both
     - rst_n in mid-traffic and an access on every port, APB included, in the first cycle after reset
   * - inflight_limit
     - both
     - second-class commands in flight per channel within the limit, first-class traffic not held by it
   * - counters
     - both
     - host and channel counters and the error logs against the testbench's counts
   * - read_latency
     - both
     - the read latency through the block against the figure of the specification
   * - fairness_unequal_weights
     - both
     - weighted shares within 3% over 50,000 cycles with unequal weights (DR9)
   * - fairness_no_ceiling
     - large
     - the same with a weight set where no host ceiling binds (DR9)
   * - isolation_p99
     - large
     - p99 read latency of a host within its reservation with seven aggressors (DR8)
   * - isolation_one_channel
     - large
     - the same with every aggressor on one channel (DR13)
   * - utilization_uniform
     - large
     - data-beat utilization under uniform traffic
   * - single_host_rate
     - both
     - one host alone at full rate against the lowest of three ceilings, each printed with the
       one that binds: the port rate, 128 outstanding over the measured round trip, and the
       tracker entries that one host may hold over the time an entry is held (DR22)
   * - trace_full_random
     - both
     - a capture of every commit under random traffic with same-line conflicts across hosts,
       lossless and then best effort, every record against the requests at the ports and the
       command order at memory (DR7)
   * - trace_ring_lossless
     - both
     - the ring full on saturated channels with the spill held to four tracker entries: host
       grants held, no record lost
   * - trace_ring_best_effort
     - both
     - the same in best-effort mode: gap records with the lost count and the first lost
       number, intact records after them, TRACE_DROPPED and TRACE_STATUS.lost
   * - trace_hot_line
     - both
     - one host repeating one line while capturing: the other hosts' p99 read latency within 64
       cycles of their figure without it, and every channel at 90% of its rate (DR12, DR17)
   * - trace_same_cycle_pair
     - both
     - two hosts' requests to one line in one cycle while capturing: both logged, in the order
       memory saw them, the second after the first completed
   * - trace_triggers
     - both
     - each trigger and each reachable stop cause with the start and stop records' causes and
       times, the host and range tie, a stop while armed and a stop with no capture
   * - trace_time_wrap
     - both
     - a capture window across the wrap of the time base: start at the window's first time,
       stop at its end, arrival times on both sides of the wrap
   * - trace_write_read_back
     - both
     - a write read straight back while capturing, beside which the other hosts keep 90% of
       their rate, and two hosts on one line in consecutive cycles, which run at 90% of their
       rate without capture (DR17)
   * - trace_triggered_under_load
     - both
     - host and range triggers with every host loaded and a channel backed up: the log holds
       exactly the post-cut requests, and no post-cut command precedes a pre-cut one (DR21)
   * - trace_reserve_withhold
     - both
     - lossless capture with every host reserve at its largest and a host holding its responses:
       the spill goes on, the other hosts keep half their rate and the flush ends (DR18)
   * - trace_stop_flush
     - both
     - a stop with many lines in the ring: TRACE_STATUS shows the flush, stopped rises after the
       last spill B and the log is complete
   * - trace_arm_refused
     - both
     - arms refused with TRACE_BASE 0, with LOG_RESERVE 0, while armed, capturing and
       flushing, counters kept, and the trace interrupt under its enable
   * - trace_reset_mid_capture
     - both
     - rst_n while capturing, an access on every port in the first cycle out of reset, the trace
       registers at their reset values, then a whole capture
   * - trace_logging_cost
     - both
     - host-served lines with lossless capture of every commit and of a sixth of them against
       none, the first a listed miss with its 20% floor, the second within 5% (DR10)

Capture checks
--------------

Every capture test reads each channel's log back from the memory model once every host
is idle, and checks it against the reference model. The start record must carry the
trigger and the cut that the model derives from the programmed triggers and the requests
at the ports. Each commit record must name a request that arrived at or after the cut,
with its host, tag, opcode, pool line and arrival time, and no request may be named
twice. Sequence numbers run on without a break, and a gap record stands for exactly the
numbers it counts. On each channel the host commands at memory from the first logged one
on must equal the commit records in order, and must be exactly the post-cut requests to
that channel. The stop record follows the last commit record with its cause and time,
padding fills the rest of its line, and TRACE_STATUS and the channel counters agree with
the log. Spill writes go to consecutive lines from the start of the region with every
strobe set and WUSER 0, and none comes after TRACE_STATUS.stopped. The testbench knows the
time base only from the TIME registers.

A stop for a full region (cause 4) is not reached at the top level, because the smallest
region holds 2^22 lines of every channel.

Replay tests
------------

A replay test records the request stream of every host as it is seen at the port,
together with each response, and the host commands of every channel in the order of
their AR and AW handshakes, with their W beats. Commands to the trace region are log
traffic and are left out. The memory model is saved at the start of the capture, with
the trace region excluded, and put back before each replay. The hosts then send their
recorded streams again, each request after a random gap, and still take the lowest
free tag, so tags follow completion timing and differ between runs (DR4). The expected
sequence number of a record is the number of host commands that the channel presented
since reset before it. A channel that presented nothing for 100 cycles before a
divergence while requests waited for it must present one within 24 cycles of the
interrupt.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Builds
     - What it checks
   * - replay_timing_seeds
     - both
     - a capture of at least 21,000 commits on the large build and 6,000 on the small
       one, with writes, masked writes, poison, unmapped requests, every host writing one
       line in one cycle and reads of lines that other hosts wrote, and the log of every
       channel against its AXI order; then three replays under timing seeds that change
       host gaps, response credits, memory latency and AXI back-pressure, each with the
       captured AXI order, the captured response of every request, done and no divergence
       (DR4, DR7)
   * - replay_diverge_mismatch
     - both
     - one host changes one request past half of its stream and holds it until the
       channels wait; the divergence record (cause 0), the interrupt, the AXI order up to
       it, every request answered, and a later start clearing the record
   * - replay_diverge_timeout
     - both
     - one host stops sending with REPLAY_TIMEOUT 1,500; the record (cause 1) names the
       channel whose record waited longest, 1,492 to 1,750 cycles after that channel's
       last command
   * - replay_diverge_gap
     - both
     - a best-effort capture whose ring fills while only first-class hosts are granted;
       the log against the capture (gap records, lost counts, TRACE_DROPPED and
       TRACE_RECORDS), then a replay that presents the commits before the first gap in
       order and diverges there (cause 2)
   * - replay_start_refused
     - both
     - a start refused with TRACE_BASE 0, a read outstanding, an extent add busy, capture
       armed, running and flushing, a log read outstanding and LOG_RESERVE 0;
       REPLAY_STATUS gains refused alone, the record and the log stay untouched, and a
       start on an idle pool is taken
   * - replay_host_fatal
     - both
     - a host goes fatal while a channel waits for its record; the divergence (cause 3)
       within 12 cycles on the lowest such channel, the other hosts finishing in live
       mode, and the restart of the port (DR19)
   * - replay_triggered_cut
     - both
     - a host trigger under load; pre-cut commands ahead of every post-cut one on each
       channel, TRACE_RECORDS equal to the post-cut commits, the start record's cause and
       cut time, then the pre-cut requests sent again in live mode and a replay of the
       post-cut streams (DR21)
   * - replay_flush_and_arm
     - both
     - a start while the flush is held at memory is refused; during replay an arm sets
       TRACE_STATUS.refused alone and writes no log, and a start sets
       REPLAY_STATUS.refused alone (DR20)
   * - replay_reset_mid_run
     - both
     - rst_n in mid-replay, an access on every port in the first cycle out of reset, every
       trace and replay register at its reset value, live traffic, then a new capture and
       replay
   * - replay_credit_kinds
     - both
     - the message model's counterexample MS-1: each host's read is logged behind the other
       host's write, and the replay with allowances of one sends reads at once and writes
       400 cycles later (DR16); the small build has one channel and runs it without the
       cross-channel order
   * - replay_abort
     - both
     - an abort in mid-replay clears active without done, diverged or a record, and every
       request is answered in live mode
   * - replay_log_slverr
     - both
     - a log read answered SLVERR in mid-replay on one channel; cause 4 at the line the model
       predicts, the channel's commands equal to the log up to the line before, the other
       channels in live mode, every request answered once and IRQ MEM_ERROR (DR23)
   * - replay_log_decerr
     - both
     - a log read answered DECERR with zero data, then one whose data decodes as start
       records; cause 4 at each line, no record skipped and no mismatch (DR24)
   * - replay_log_poison
     - both
     - a log read answered OKAY with RUSER 1 gives cause 4; a poisoned line past
       REPLAY_LENGTH gives done and no divergence (DR24)
   * - replay_damaged_spill
     - both
     - two captures of one set of streams under two timing seeds, the second losing one
       spill write; TRACE_STATUS.damaged and TRACE_DAMAGED against the model, memory keeping
       the first capture's line, and a replay that diverges there with cause 4 (DR25)
   * - trace_damaged_kept
     - both
     - the lowest failed spill line is kept, an arm stopped before its start keeps it, the
       start of a host-triggered capture clears it, and reset clears it (DR25)

Capture rule tests
------------------

Each counterexample of the capture-rule model that no other test places has a directed
test. Times are taken at the AXI ports, and the bounds come from the latency tables of the
specification. Every test checks AXI order, every response and the log against the AXI
sequence with the reference model, and checks that its case was placed.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Test
     - Builds
     - What it checks
   * - capture_rule_commit_compare
     - both
     - a host's second request to a line two cycles after its first, and another host's head
       of that line one cycle after the pick, while capturing; neither is granted before the
       first's R or B, and a head of another bucket goes at the unloaded latency (CR-2)
   * - capture_rule_filter
     - both
     - heads of the same line, of the same filter bucket (pool line XOR 0x4008) and of
       another bucket two cycles after a pick; the first two wait for the R or B, the third
       and a witness head go at the unloaded latency (CR-3)
   * - capture_rule_two_drops
     - both
     - a read and a write of one bucket answered in the same cycle; later heads of both lines
       go at the unloaded latency while capture runs (CR-6)
   * - capture_rule_start_drain
     - both
     - a command picked three cycles before a host-triggered start, with post-cut heads of
       its line and of another bucket waiting; no host command appears before its R or B
       plus a pick, and the log equals the AXI sequence (CR-7)
   * - capture_rule_strict_issue
     - both
     - two commands committed under the rule, a stop, then a second command to the first
       line picked in live mode while AR and AW are held; the command committed under the
       rule issues first, and the log equals the AXI sequence (CR-8)

Unit benches
============

The hazard unit and the arbiter have benches of their own with independent
models (``dv/unit/hazard``, ``dv/unit/arbiter``). The ingress, extent table,
QoS, register, tracker and response units and the RAM wrappers have benches
too. The hazard bench replays the counterexamples of the hazard model.

The capture and replay units have benches with independent models as well:

* ``dv/unit/logger``: record packing, gap records, ring wrap, the lossless
  hold, the one-port arbitration of the ring, padding and flush, the record
  limit, the full-region stop with a small region, and replay fill from log
  read data returned out of order.
* ``dv/unit/replay``: the record stream, the gate handshake at half rate,
  REPLAY_LENGTH and stop records, and mismatch, timeout, gap and fatal-host
  divergences with every field of the record.
* ``dv/unit/trace_control``: both controls, with every arm and replay
  refusal, each trigger and stop cause, simultaneous triggers, the window
  across the wrap, flush, done, the first of simultaneous divergences and
  abort.
* ``dv/unit/arbiter`` and ``dv/unit/hazard`` also cover the capture rule, the
  start drain, the hold of young heads and strict issue per entry, and
  ``dv/unit/tracker`` the log commands.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` at the formal
build's sizes (two hosts, four trackers), each over a harness that leaves the
unit's inputs free but for the assumptions that the specification gives for
its interfaces. Each property is also a concurrent assertion in the bound
checker of its unit, which runs in every simulator test. ``dv/formal/run_formal.py``
copies the design into a work folder for each proof, runs the proof and
requires it to pass, then plants each fault of the proof's ``faults.tsv`` in a
fresh copy and requires a counterexample. The faults are deliberate test bugs,
never in the design. A proof that fails, errs, times out or prints a status
that the runner cannot read fails the target.

.. list-table::
   :header-rows: 1
   :widths: 16 40 22 22

   * - Proof
     - Property
     - Mode and depth
     - Planted faults
   * - tags
     - no host has two outstanding requests with one tag, no two live tracker
       entries carry one AXI ID, and every accepted request is answered once
       with its own tag; ingress, tracker and response return together, the
       memory an unconstrained legal AXI slave
     - bounded, depth 16 (bounded model check), without a cover run; the
       induction did not close (see the README's known issues)
     - T1 a busy tag accepted, T2 an offered tracker entry left in the free
       pool, T3 an ERR answered without popping its queue entry, T4 an ERR
       with the tag of the request behind it
   * - order
     - two grants to one line reach AXI in grant order, each after the earlier
       one has completed, in live and strict issue, with completions in any
       order the AXI rules allow
     - k-induction, unbounded (k = 4); a bounded search of depth 14
       supplies counterexamples; cover of depth 22
     - O1 no match against the grant in H2, O2 a strict command held as if it
       had a predecessor, O3 a command presented ahead of the one waiting in
       the tracker's queue
   * - wait
     - a second-class requester that is a candidate in every cycle is granted
       within the sum over the other weighted requesters of (2 x W - 1)
       second-class grants to others, and a first-class one within NUM_HOSTS
       first-class grants to others
     - k-induction, unbounded (k = 2); a bounded search of depth 10 with
       weights of at most 3 supplies counterexamples; cover of depth 10
     - deficit_uncapped, pointer_kept, first_class_frozen
   * - replay
     - a presented record whose named host's head matches is granted within
       the bound of the specification, otherwise the channel diverges within
       REPLAY_TIMEOUT + 1 cycles, and a replaying channel never keeps its gate
       closed without a record for more than 3 cycles while the log offers a
       line
     - k-induction, unbounded (k = 12); cover of depth 12
     - gate_shut, timeout_stuck, done_gate_kept

The wait proof found a fault in the arbiter: a turn holder whose deficit was
cleared while first-class grants held the pointer still could start a fresh
turn in place again and again, so a second-class host waited past the bound.
The arbiter now ends such a turn and moves the pointer on, and the
specification states it (Arbitration).

Coverage
========

``make coverage`` builds the top-level testbench in Verilator with line, branch
and user coverage, once for the large build and once for the small build, and
runs every run of ``dv/tests/list.txt`` on the build it names. Each run starts
from a random state with the bound checkers and their assertions compiled in,
as under ``make test``. A failed run fails the target unless it is listed in
``dv/tests/known_failures.txt``, and the report is written all the same. The
coverage data of all runs of both builds is merged, and every hit count is
read from the merged data. Verilator returns 0 from ``get_coverage()`` and
ignores ``binsof``, so neither is used, and the covergroups use plain crosses
only. The report is written to ``coverage/report.txt`` in the build folder.

Line and branch coverage is counted over the files of ``rtl/``, without the
bound checkers. A point in a module with several instances counts as reached
when any instance reached it. The report gives the figures of every file for
each build and merged, and a total for each unit that spans several files.
The files of ``rtl/common``, which several units use, are grouped as common.
The target fails when the merged line coverage or the merged branch coverage
is below 90%.

A line, a branch arm or a cover point may be excluded only when the top-level
testbench cannot reach it, and the exclusion must give its reason on the same
line of ``dv/coverage_exclusions.txt``. The target fails on an exclusion
without a reason, on one that matches nothing and on one whose point was
reached, so that an exclusion is removed once it no longer holds.

The target fails when a cover point of the table below is not hit. A cover
property is hit when its count is not zero, and a covergroup point when every
one of its bins is. The target also fails when the coverage data holds a cover
point that the table does not list. Cover properties are named by checker and
label, and covergroup points by covergroup and coverpoint.

.. list-table::
   :header-rows: 1
   :widths: 36 44 20

   * - Cover point
     - Shows
     - Where
   * - ``response_cover.opcode``
     - DATA, CMP and ERR responses at every port
     - ``dv/tb/tb_edg.sv``
   * - ``response_cover.error``
     - each error code from 1 to 5 in an ERR
     - ``dv/tb/tb_edg.sv``
   * - ``response_cover.load_class``
     - each load class in a response
     - ``dv/tb/tb_edg.sv``
   * - ``response_cover.poison``
     - DATA with poison clear and set
     - ``dv/tb/tb_edg.sv``
   * - ``response_cover.opcode_by_class``
     - every response opcode with every load class
     - ``dv/tb/tb_edg.sv``
   * - ``memory_cover.rresp``
     - each RRESP code on a taken R
     - ``dv/tb/tb_edg.sv``
   * - ``memory_cover.bresp``
     - each BRESP code on a taken B
     - ``dv/tb/tb_edg.sv``
   * - ``memory_cover.ruser``
     - RUSER clear and set on a taken R
     - ``dv/tb/tb_edg.sv``
   * - ``memory_cover.ar_stalled``
     - ARVALID held against ARREADY low, and AR taken
     - ``dv/tb/tb_edg.sv``
   * - ``memory_cover.w_stalled``
     - WVALID held against WREADY low, and W taken
     - ``dv/tb/tb_edg.sv``
   * - ``memory_cover.wstrb_full``
     - W beats with every strobe set and with some clear
     - ``dv/tb/tb_edg.sv``
   * - ``release_cover.in_flight``
     - the map write of a release while an owner has requests outstanding
     - ``dv/tb/edg_coverage.sv``
   * - ``ring_full_cover.lossless_hold``
     - the lossless hold of a ring while every active host has a request waiting on its
       channel
     - ``dv/tb/edg_coverage.sv``
   * - ``ring_full_cover.best_effort_drop``
     - a record dropped while every active host has a request waiting on the channel
     - ``dv/tb/edg_coverage.sv``
   * - ``divergence_cover.mismatch``
     - a divergence for a mismatch (cause 0) after the replay granted a record
     - ``dv/tb/edg_coverage.sv``
   * - ``divergence_cover.timeout``
     - the same for a timeout (cause 1)
     - ``dv/tb/edg_coverage.sv``
   * - ``divergence_cover.gap``
     - the same for a gap record (cause 2)
     - ``dv/tb/edg_coverage.sv``
   * - ``divergence_cover.host``
     - the same for a fatal or inactive named host (cause 3)
     - ``dv/tb/edg_coverage.sv``
   * - ``divergence_cover.log_error``
     - the same for a failed log line (cause 4)
     - ``dv/tb/edg_coverage.sv``
   * - ``fatal_cover.cause``
     - a port going fatal while another host has requests outstanding, with each cause
       from 1 to 7
     - ``dv/tb/edg_coverage.sv``
   * - ``fatal_cover.own_requests``
     - a port going fatal with requests of its own outstanding
     - ``dv/tb/edg_coverage.sv``
   * - ``same_line_cover.writes``
     - writes of two hosts to one line enqueued with the same arrival time
     - ``dv/tb/edg_coverage.sv``
   * - ``time_wrap_cover.capture``
     - the time base wrapping to 0, with capture idle and with capture running
     - ``dv/tb/edg_coverage.sv``
   * - ``edg_arbiter_sva.c_back_to_back``
     - one host popped in two consecutive cycles
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_first_class``
     - a first-class grant taking a tracker entry
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_log_grant``
     - a grant to the log requester
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_replay_grant``
     - a grant of a replayed record
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_inflight_full``
     - the second-class in-flight count at INFLIGHT_LIMIT
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_strict_grant``
     - a host grant under the capture rule
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_logged_grant``
     - a grant that is logged
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_bucket_shared``
     - a grant counted in an in-flight filter bucket that is already taken
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_second_wait_bound``
     - a weighted second-class requester granted after the longest wait that the
       Arbitration section of the specification allows
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_replay_matched_granted``
     - a queue head matching its replayed record, granted in the next cycle
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_extent_table_sva.c_release_drain``
     - the map write of a release
     - ``rtl/checkers/edg_extent_table_sva.sv``
   * - ``edg_hazard_sva.c_pipe_match``
     - a grant to the line of the grant before it, still in H1
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_h1_completing``
     - a grant in the cycle its predecessor completes
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_requalify``
     - an entry in H2 whose predecessor completes in the same cycle
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_two_completions``
     - two completions in one cycle
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_two_wakes``
     - two completions in one cycle that each wake a successor
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_grant_at_wake``
     - a grant in the cycle of a wake
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_order_turn``
     - a ready new entry taking its turn among woken entries
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_hazard_sva.c_strict_holds_wake``
     - a woken entry held by strict issue
     - ``rtl/checkers/edg_hazard_sva.sv``
   * - ``edg_replay_sequencer_sva.c_log_error``
     - a divergence for a failed log line (cause 4)
     - ``rtl/checkers/edg_replay_sequencer_sva.sv``
   * - ``edg_replay_sequencer_sva.c_done_before_marked``
     - a channel done while a failed log line waits behind its last record
     - ``rtl/checkers/edg_replay_sequencer_sva.sv``
   * - ``edg_trace_control_sva.c_arm_while_damaged``
     - an arm taken while TRACE_STATUS.damaged is set
     - ``rtl/checkers/edg_trace_control_sva.sv``
   * - ``edg_trace_logger_sva.c_marked_after_marked``
     - a marked line presented to the replay after an earlier marked line
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_failed_read``
     - a log read with SLVERR, DECERR or poison filling the ring
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_poisoned_read``
     - a log read with OKAY and RUSER 1 filling the ring
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_damaged_read``
     - a clean log read of the damaged region line, marked all the same
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_damage_lowered``
     - a failed spill write below the damaged line already held
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_write_waits``
     - a staged spill write that must wait before it is granted
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_drop``
     - a commit record dropped
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_gap_and_commit``
     - a gap record and a commit record written in one cycle
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_stop_waits``
     - a stop record waiting for room
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_commit_with_stop``
     - a commit record taken in the cycle of the stop
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_clear_with_start``
     - the clear of an arm and the start in one cycle
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_line_write_over_spill``
     - a line written into the ring while unread lines wait and no spill read is made
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_fill_over_present``
     - log read data filling the ring while the line at the read pointer is not yet
       presented
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_ring_full``
     - every line of the ring in use
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_stage_full``
     - the spill stage full
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_hold``
     - the lossless hold
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_region_full``
     - the stop for a full region
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_limit``
     - the record limit reached
     - ``rtl/checkers/edg_trace_logger_sva.sv``
   * - ``edg_trace_logger_sva.c_line_formed_back_to_back``
     - ring lines formed in consecutive cycles
     - ``rtl/checkers/edg_trace_logger_sva.sv``
