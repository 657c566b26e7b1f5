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

Unit benches
============

The hazard unit and the arbiter have benches of their own with independent
models (``dv/unit/hazard``, ``dv/unit/arbiter``). The ingress, extent table,
QoS, register, tracker and response units and the RAM wrappers have benches
too. The hazard bench replays the counterexamples of the hazard model.

Planned with the trace logger and replay sequencer
===================================================

* A capture with one host reading one line repeatedly among busy hosts, to
  show that the channel keeps its throughput and the other hosts their
  latency, because a head whose line is in flight is not eligible while
  capturing (DR12).
* A replay of a captured run under other timing seeds, with hosts that
  allocate tags by completion timing, requiring identical channel sequences
  and data (DR4), and with same-line conflicts, comparing the captured AXI
  order, the log and the replayed AXI order (DR7).
* A replay whose streams diverge in mid-run, with the divergence record and
  the fallback to live mode.
* The ring full while a channel is saturated, in lossless and best-effort
  modes, and a wrap of the time base during a capture window.
* The logging cost at full rate and with a triggered capture (DR10).
