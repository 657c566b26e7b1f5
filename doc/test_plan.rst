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
