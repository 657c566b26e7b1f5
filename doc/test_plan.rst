=========
Test plan
=========

The top-level testbench drives ``edg_top`` with one host agent per port, one
AXI4 memory model per channel and an APB driver, and checks every memory
command and every response against the C reference model. Every run starts
from a random state of the design with the bound checkers compiled in. The
runs are listed in ``dv/tests/list.txt`` with their build, seed and cycle
limit, and ``make test`` runs them after the unit benches, in CI among them.
Where one build checks the same as the other, the second build's run is kept
in ``dv/tests/other_build.txt`` instead, outside CI (see Runs outside CI).

Top-level tests
===============

.. list-table::
   :header-rows: 1
   :widths: 24 9 7 60

   * - Test
     - Builds
     - Seed
     - What it checks
   * - smoke_all_ops
     - both
     - 1
     - every opcode from every host through every channel, decode errors (unmapped,
       read-only and write-only extents, the trace region), SLVERR, DECERR, poison and
       EXOKAY on chosen lines with IRQ MEM_ERROR, then the register checks (unmapped
       offsets, shadowed read-back, allowance clamping, ERR_LOG, the time base wrap at
       2^48) and a random mix with unmapped and poisoned requests
   * - same_line_same_cycle
     - both
     - 2
     - two hosts writing one line in the same cycle, memory order against the model
   * - read_after_other_write
     - both
     - 3
     - a read of a line after another host's write to it
   * - masked_writes_one_line
     - both
     - 4
     - masked writes of several hosts to one line, applied in commit order
   * - hazard_timing_top
     - both
     - 8
     - same-line requests sent at offsets around a predecessor's completion (DR1, DR2)
   * - extent_release_drain
     - both
     - 5
     - three releases, each with a request to the released extent held back by the host's
       max-rate bucket while its traffic elsewhere completes, the host's service within
       its max bucket, then the extent given to another host (DR5)
   * - release_race
     - both
     - 19
     - requests sent at every offset from 8 cycles before to 8 after a release command, the extent then granted to another host (DR11)
   * - extent_refusal_at_end
     - both
     - 87
     - a second extent command written at each cycle from before to after the end of a running add and of a release held by a read, with EXT_STATUS, IRQ EXTENT_DONE and both commands' map changes checked against the model, and at least one refusal in the cycle the running command ends (DR26)
   * - extent_coherent_refusals
     - both
     - 91
     - every refusal of a coherent add and release and their order, a coherent pool extent
       refused at a second index and for another owner set, a plain add refused over it, a
       plain mapping made first not detected, releases that name part of a coherent
       mapping's owners, a plain entry beside it or two coherent pool extents, commands
       refused while a held release runs, the claim kept after a refused release, and the
       pool extent free again after the release
   * - extent_coherent_release
     - both
     - 92
     - a coherent release with a read and a write of every owner held at memory and a write sent during the first drain, EXT_STATUS, IRQ_STATUS and the interrupt checked in both drains, every request classified by the step it saw
   * - extent_coherent_reset
     - both
     - 93
     - a reset before the releasing write, in the first drain and in the second drain of a coherent release, then a coherent add refused during the map clear and taken after it, with owners sending at their first credit
   * - reset_clear_random_ram
     - both
     - 6
     - accesses to unmapped extents from random map contents after reset, adds that succeed (DR6)
   * - extent_commands, extent_refusal_order
     - both
     - 22, 24
     - command codes that do nothing, every refusal status, a command while another is busy, refusal order
   * - saturate_one_channel
     - both
     - 7
     - one host at full link rate to one channel, with the queue overflow assertions (DR3)
   * - credit_shares
     - both
     - 12
     - credits of each kind within their own share and allowance (DR16)
   * - fatal_each_cause
     - both
     - 9
     - each fatal condition under traffic while the other hosts keep their service, then restart
   * - link_down_during_clear
     - both
     - 17
     - link-up falling during the map clear makes the host fatal
   * - response_timeout
     - both
     - 10
     - a host withholding response credits goes fatal and another host's release still completes (DR15)
   * - restart_credits
     - both
     - 20
     - credits start from zero on both sides after a restart and after reset, old credits are void (DR14)
   * - reset_mid_traffic
     - both
     - 11
     - rst_n in mid-traffic and an access on every port, APB included, in the first cycle after reset
   * - inflight_limit
     - both
     - 21
     - second-class commands in flight per channel within the limit, first-class traffic not held by it
   * - counters
     - both
     - 23
     - host and channel counters and the error logs against the testbench's counts
   * - read_latency
     - both
     - 25
     - the read latency through the block against the figure of the specification
   * - fairness_unequal_weights
     - both
     - 13
     - weighted shares within 3% over 50,000 cycles with weights 8,4,2,2,1,1,1,1 and every
       other register at its reset value. Every host sends RD and WR with equal chance to two
       extents that all hosts share, at memory latency 100. The ceiling of each host is
       measured first with that host alone under the same traffic (DR9)
   * - fairness_no_ceiling
     - large
     - 14
     - the same with weights 1,2,1,2,1,2,1,2, where no ceiling may bind (DR9)
   * - fairness_read_only
     - both
     - 168
     - the same as fairness_unequal_weights with RD only
   * - fairness_short_latency
     - both
     - 169
     - the same with RD only at memory latency 40
   * - fairness_long_latency
     - both
     - 170
     - the same with RD and WR at memory latency 150, the loaded latency that the trackers
       are sized for
   * - fairness_low_latency
     - both
     - 171
     - the same with RD and WR at memory latency 20, where the fullest channel queue of a
       host paces its credits and its other queues run empty at times (DR39)
   * - fairness_short_latency_mixed
     - both
     - 172
     - the same with RD and WR at memory latency 40 (DR39)
   * - fairness_long_latency_reads
     - both
     - 173
     - the same with RD only at memory latency 150 (DR39)
   * - fairness_heavy_hosts
     - both
     - 174
     - the same with weights 8,1,8,8,1,1,1,1 (8,1 on the small build) at memory latency 100,
       where the hosts of weight 8 are held by their ceilings beside hosts of weight 1. A host
       held by its tags loses share for every cycle that its round trip grows under load, and
       the hosts of weight 1 take what it loses, which is several times as large against their
       own smaller shares. The run prints the mean round trip of each host alone and under load
   * - fairness_heavy_hosts_reads
     - both
     - 175
     - the same as fairness_heavy_hosts with RD only
   * - fairness_heavy_hosts_long
     - both
     - 176
     - the same as fairness_heavy_hosts at memory latency 150
   * - fairness_heavy_hosts_long_reads
     - both
     - 177
     - the same as fairness_heavy_hosts with RD only at memory latency 150
   * - fairness_four_heavy_long_reads
     - large
     - 178
     - the same with weights 8,8,8,8,1,1,1,1, RD only, at memory latency 150. The small build
       would take two equal weights, a weaker case than the runs above, so the run is kept on
       the large build only
   * - isolation_p99
     - large
     - 15
     - p99 read latency of a host within its reservation, at most 64 cycles above its
       unloaded figure with seven aggressors (DR8)
   * - isolation_one_channel
     - large
     - 18
     - the same with every aggressor on one channel (DR13)
   * - utilization_uniform
     - large
     - 16
     - at least 90% of the data beats used under uniform saturating traffic over 40,000
       cycles (DR8)
   * - single_host_rate
     - both
     - 26
     - one host alone at full rate against the lowest of three ceilings, each printed with the
       one that binds: the port rate, 128 outstanding over the measured round trip, and the
       tracker entries that one host may hold over the time an entry is held, at least
       97% of it (DR22), a known failure on the small build
   * - load_class_error_minimum
     - both
     - 161
     - a host with a MIN_RATE of a tenth of a line per cycle on every channel, a read
       allowance of 8 and far less traffic, a fifth of it to an unmapped extent: its ERR
       responses carry class 0 with the codes of the model, and no response is capped or
       back-pressured
   * - snoop_class_victims_held
     - both
     - 165
     - an SNP_DATA and an SNP_INV to a host whose min buckets are full (class 0) and to a
       host whose MAX_DEPTH is 0 (class 2), the class read at the port. Then, under capture,
       every host fills a filter set of its own and misses twice into it while a read of
       each victim line is held at memory, so the capture rule keeps the oldest victim from
       being evicted: FILTER_VICTIMS rises by 2 x NUM_HOSTS with EVICTIONS unchanged, and
       after the release every victim is evicted with one SNP_INV to its host
   * - coherent_owner_requests
     - both
     - 166
     - the owner of a line sends RDO, RDS, RDO, WRM, RDO and WR to it, one at a time: no step
       snoops any host, the model's owner and holders follow each step, and a read of another
       host then returns the WR's data without a snoop
   * - coherent_replay_start_walk
     - both
     - 167
     - an empty replay started while one host owns a modified line and the last host shares
       another: the start walk sends exactly one SNP_INV to each, neither line stays cached,
       and memory then returns the owner's store
   * - trace_full_random
     - both
     - 30
     - a capture of every commit under random traffic with same-line conflicts across hosts,
       lossless and then best effort, every record against the requests at the ports and the
       command order at memory (DR7)
   * - trace_ring_lossless
     - both
     - 31
     - the ring full on saturated channels with the spill held to four tracker entries: host
       grants held, no record lost
   * - trace_ring_best_effort
     - both
     - 32
     - the same in best-effort mode: gap records with the lost count and the first lost
       number, intact records after them, TRACE_DROPPED and TRACE_STATUS.lost
   * - trace_hot_line
     - both
     - 33
     - one host repeating one line while capturing: the other hosts' p99 read latency within 64
       cycles of their figure without it, and every channel at 90% of its rate (DR12, DR17)
   * - trace_same_cycle_pair
     - both
     - 34
     - two hosts' requests to one line in one cycle while capturing: both logged, in the order
       memory saw them, the second after the first completed
   * - trace_triggers
     - both
     - 35
     - each trigger and each reachable stop cause with the start and stop records' causes and
       times, the host and range tie, a stop while armed and a stop with no capture
   * - trace_time_wrap
     - both
     - 36
     - a capture window across the wrap of the time base: start at the window's first time,
       stop at its end, arrival times on both sides of the wrap
   * - trace_write_read_back
     - both
     - 37
     - a write read straight back while capturing, beside which the other hosts keep 90% of
       their rate, and two hosts on one line in consecutive cycles, which run at 90% of their
       rate without capture (DR17)
   * - trace_triggered_under_load
     - both
     - 38
     - host and range triggers with every host loaded and a channel backed up: the log holds
       exactly the post-cut requests, and no post-cut command precedes a pre-cut one (DR21)
   * - trace_reserve_withhold
     - both
     - 39
     - lossless capture with every host reserve at its largest and a host holding its responses:
       the spill goes on, the other hosts keep half their rate and the flush ends (DR18)
   * - trace_stop_flush
     - both
     - 40
     - a stop with many lines in the ring: TRACE_STATUS shows the flush, stopped rises after the
       last spill B and the log is complete
   * - trace_arm_refused
     - both
     - 41
     - arms refused with TRACE_BASE 0, with LOG_RESERVE 0, while armed, capturing and
       flushing, counters kept, and the trace interrupt under its enable
   * - trace_reset_mid_capture
     - both
     - 42
     - rst_n while capturing, an access on every port in the first cycle out of reset, the trace
       registers at their reset values, then a whole capture
   * - trace_logging_cost
     - both
     - 43
     - host-served lines with lossless capture of every commit and with a window trigger
       over a sixth of the measurement, each against none, the first cost reported as a
       listed miss with its floor of about 20%, the second logging at most a fifth of the
       commits at a cost of at most 5% (DR10)
   * - coherent_opcode_decode
     - both
     - 121
     - RDS, RDO, WB and EVC against every decode check in its order (ERR 1, 6, 2 and 3,
       also on plain read-only, write-only and trace-region entries), the opcodes that one
       right allows passing, each alone on a coherent line with its data and memory
       commands, the credit kind of each opcode with the other kind's allowance held at
       one, and opcodes 7 and 10 to 15 making their host fatal with cause 2 while the other
       hosts are served, with no snoop sent at any port
   * - coherent_registers
     - both
     - 122
     - BUILD, SNOOP_TIMEOUT, SNOOP_TIMEOUTS, EVICT_RESERVE, WALK_STATUS, the filter blocks
       and STATUS.clearing at reset, field widths, read-only writes and unmapped offsets,
       the active EVICT_RESERVE (reset, committed, 0 used as 1, pending) in the tracker
       entries one host reaches, every filter counter after a known sequence against the
       outcome table and the model, and WALK_STATUS while a release walk waits for an
       answer
   * - coherent_answer_errors
     - both
     - 123
     - answers naming no snoop (none sent, answered already, sent to another host, an entry
       or channel the build lacks) give cause 8, an owner's answer without data and a
       holder's with data cause 9 with the reader's line poisoned or not, a snoop left
       unanswered gives cause 10 within its bounds, one answered at the timeout or with the
       check disabled none, a pending SNOOP_TIMEOUT waits for COMMIT, and SNOOP_TIMEOUTS
       rises by one for each host made fatal with cause 10 and by none for causes 8 and 9
   * - coherent_fatal_host
     - both
     - 124
     - a host fatal with a WB, an RDO and an RDS queued and owned lines whose poison
       writes are held: STATUS.clearing and WALK_STATUS while its walk waits, a restart
       ignored while clearing and taken after, the owned lines poisoned, the WB landed,
       POISONED_LINES, EVICTIONS and FILTER_VICTIMS, and a snoop to the restarted host only
       for a line it takes afterwards (DR30)
   * - coherent_fatal_restart
     - both
     - 127
     - a host falls while another host's WR or RDO of a line it holds has a snoop for it
       planned behind the requester's own RD held at memory, or staged behind a DATA that
       waits for a response credit, each way for both hosts of a pair. The requester ends
       with CMP or memory's data unpoisoned, the host is restarted by the first restart
       that is taken (WR) or after its walk (RDO), and nothing meant for it before its fall
       reaches it afterwards
   * - coherent_release
     - both
     - 125
     - a coherent release of lines owned and modified by several hosts, with a WB sent
       around the command and an owner's WB before its answer to the walk's snoop; while the
       snoop is held every other opcode gets ERR 1 and WB and EVC complete, and the owners'
       data is in memory afterwards (DR29)
   * - coherent_reset
     - both
     - 126
     - a reset twice in coherent traffic with a snoop outstanding, an answer to it and an
       access on every other port in the first cycle out of reset, the coherent registers
       and counters at their reset values, and no snoop for a line held before the reset
   * - coherent_smoke
     - both
     - 100
     - one line of every channel taken through RDS by two hosts, an upgrade by RDO,
       an RDS of the stored owned line, RDO of a shared and of an owned line, WB, RD,
       RDS and EVC, one request at a time with memory at 16 cycles: SNP_INV to a
       holder and to an owner and SNP_DATA, each host answering with SNP_ACK and
       SNP_DATA_ACK, every snoop and response against the model in commit order, the
       readers' data equal to the owner's store, and the filter counters and holders at
       the end. It ends within 6,000 cycles on the large build and 4,000 on the small
       build, and also runs on the netlist of the small build
   * - coherent_two_hosts
     - both
     - 101
     - two hosts share a line on every channel, upgrade it and pass its ownership back and
       forth with a store each time, every snoop and its kind against the outcome table in
       commit order, the owner's data at every DATA and after each WB, and the holders and
       filter counters of the model at the end
   * - coherent_uncached
     - both
     - 102
     - RD, WR and WRM of another host on owned and shared lines: SNP_DATA for a read, SNP_INV
       to the holders of a shared line written, no snoop for a read of a shared line, the
       WR's discard of the owner's line, the WRM's merge over the written-back line, RD by
       the owner reading memory without its own changes, and an RDO answered with SLVERR
       whose owner answers a later read with poison
   * - coherent_failed_writeback
     - both
     - 164
     - an owner's write-back for another host's RD, RDS, RDO and WRM answered with SLVERR
       and with DECERR on every channel, and an owned victim's write-back answered with an
       error: the poison write follows and no second one, the commit's own access comes
       after the poison write, the commit gets ERR 4 or 5 with the code that the model takes from the failed
       B, never DATA, the snoops and states after are the table's, and a later RD of the
       line reads poisoned DATA
   * - coherent_writeback_race
     - both
     - 103
     - an owner's WB and another host's RD, RDS or RDO at the port up to three cycles apart in
       either order, an RDS and RDO pair answered from the data of one WB in flight, and the
       reader's data equal to the owner's store in every order
   * - coherent_evict_race
     - both
     - 110
     - an owner's EVC of its clean or modified line and another host's RD, RDS or RDO of the
       line at the ports up to three cycles apart in either order, each pair sent again until
       it leaves the ports as planned: at most one snoop, the reader gets the owner's kept
       line when its commit came first and memory's line otherwise, the states left against
       the model in the order that won, and both orders seen
   * - coherent_same_cycle
     - both
     - 104
     - two hosts' requests to one line in one cycle from an absent, shared and owned line,
       the first host's RDS or RDO (absent), EVC or RDO (shared) or WB (owned) beside the
       second's RDS, RDO, RD, WR or WRM, each pair sent again up to four times until both
       leave the ports in one cycle, the snoops of each host and the holders and owner left
       equal to those of one of the two commit orders in the model, which then takes that
       order, and how often each order won
   * - coherent_full_set
     - both
     - 105
     - a set filled way by way, misses whose victims are shared and owned, the eviction's
       snoop and write-back, and the victim line taken by an RDO one and two requests after
       the miss while it waits in the victim buffer (DR27), the evicted owner's data read
       back from memory, victims by the replacement rule, each premise reached within three
       attempts
   * - coherent_filter_pointer
     - both
     - 162
     - on every channel a set filled, a miss that moves the replacement pointer past way 0,
       an EVC that frees way 2 and a new line placed there while the pointer names way 1,
       then a second miss: each victim is the line that the model's filter empties, only its
       holders are snooped, and the host caches equal the model's holders
   * - coherent_victims_full
     - both
     - 163
     - every victim slot of one channel taken by owned victims whose write-backs are held
       at memory (two misses of every host into one full set), a further RDO of a host
       without a free slot left unanswered until the B are released, then every eviction
       completed with the owners' data, and holders and filter counters against the model
   * - coherent_random
     - both
     - 106
     - every host on four coherent lines per channel with fills, upgrades, silent stores,
       WB, EVC, silent drops and uncached requests beside plain traffic, host caches judged
       by the host-view table and each other, then every line given back. The commit order
       of every line is derived from the ports (see Derived commit order) and must explain
       every snoop and every response of the line. The host caches at the end equal the
       holders and owner that the derived order leaves, no victim is made, and GRANTS,
       LOOKUPS, SNOOPS, OWNER_TRANSFERS, POISONED_LINES and EVICTIONS agree with the model
   * - coherent_thrash
     - both
     - 107
     - one host missing into full sets without end beside hosts reading lines they hold,
       whose rate is kept near its value alone and whose p99 latency may grow by no more
       than one grant of each other reader, the thrashing host's turn and its two
       evictions, and the
       host's miss rate within the bound that its own two victim slots set, 2 / (T + 5),
       and at least a quarter of it (DR32)
   * - coherent_capture_replay
     - both
     - 108
     - a capture that starts with a modified owned line, a clean owned line and a line
       shared by two hosts, which the start walk evicts with the owner's data in memory
       before the first logged commit, then coherent and plain traffic of every host with
       evictions and no record dropped. The log of every channel is checked by the capture
       model as in the other capture tests (see Capture checks), and again against the
       hosts' post-cut streams (each host's commit records its requests in port order with
       their tags, one eviction record per eviction after the start walk, sequence numbers
       without a hole up to the stop record). Three replays under timing seeds from memory
       as the start walk left it follow, each done without divergence with the captured AXI
       order and responses and no line held at the end (DR31)
   * - coherent_figures
     - both
     - 109
     - the figures of the documents, each printed: RDS hits on lines that every host shares
       at 0.9 lines per cycle or more on every channel, the latency of an RDO of a line
       that another host owns against the sum of the paths of the latency table, and misses
       into full sets of one channel with victims not owned at no more than
       min(EVICT_RESERVE / T, 2 x NUM_HOSTS / (T + 5), 1/2) and at least 80% of it
   * - coherent_co1
     - both
     - 141
     - CO-1: A's WB in flight answers B's SNP_DATA with the line, A's WB held in its queue by a
       max depth of 0 while B's RDO, or in a second round an eviction of the line, snoops A
       again, which must take SNP_ACK without making A fatal; B's data, one W beat for the
       whole sequence, and the WB's CMP without a write
   * - coherent_co2
     - both
     - 142
     - CO-2: A withholds response credits with four responses ahead of its RDO's DATA, so the
       DATA waits outside staging while B's RDS is woken; the SNP_DATA must leave the port
       after the DATA and be answered with the line, with the model in commit order
   * - coherent_co3
     - both
     - 143
     - CO-3: as coherent_co2 with A's DATA waiting in its staging FIFO when B's snoop becomes
       ready
   * - coherent_co4
     - both
     - 144
     - CO-4: A owns Y and Z and its RDO of X is held when B's RDS of X, Y and Z commit, in
       three rounds: X's read held at memory live, the same while capturing, and A's DATA
       of X behind four responses in its full staging FIFO while capturing. Live, the
       SNP_DATA of Y and then Z reach A while X waits, under the capture rule B's RDS of X
       holds B's queue back, and without credits the SNP_DATA of X leaves after A's DATA of
       X. In every round Z's snoop waits for an answer that frees an owner slot, no more
       than two SNP_DATA are outstanding at A, and all three reads complete with A's data
       (DR28)
   * - coherent_co5
     - both
     - 151
     - CO-5: A stores and sends WB while B's SNP_DATA waits for A's response credits; A's
       answer carries the WB's line, B reads A's store, and the WB completes without a write
   * - coherent_co6
     - both
     - 146
     - CO-6: another host's WR of an owned line, answered after 0 to 40 cycles; the WR's data
       is the only W beat and a later read returns it
   * - coherent_co7
     - both
     - 147
     - CO-7: B's WB sent after A's WR committed and before its SNP_INV reached B, which
       answers from the WB; the stale WB completes with CMP and no write, and a later read
       returns A's data
   * - coherent_co8
     - both
     - 148
     - CO-8: a fatal host's RDO queued at its fall commits as RD, the next RDS gets memory's
       data unpoisoned, and POISONED_LINES stays (DR30)
   * - coherent_co9
     - both
     - 149
     - CO-9: B's RDS commits ahead of the queued WB of a fatal owner, with the fall before
       the SNP_DATA leaves the pool and after it reached the owner; B's data is poisoned,
       POISONED_LINES rises by one, the WB writes nothing and the line stays poisoned
   * - coherent_co10
     - both
     - 150
     - CO-10: A's RDO committed and its DATA held for want of credits when A falls; B's
       RDS data, POISONED_LINES, the W beats and a later read must agree on one of the two
       outcomes that Fatal hosts allows, poison written or none
   * - coherent_co11
     - both
     - 152
     - CO-11: the fatal owner's WB held in its queue for 400 cycles keeps STATUS.clearing set
       and the walk waiting without a poison write; the WB then writes the line and a read
       returns it unpoisoned (DR30)

Derived commit order
--------------------

Where coherent requests of several hosts overlap, the test cannot know the commit
order beforehand, so the reference model derives it for every line once every host
is idle. It keeps each line's requests that passed decode and, for every host, the
responses and snoops of the line in the order they left its port. An order of the
line's commits is accepted when all of these hold:

* the commits of one host follow its port order,
* a commit is made at least 6 cycles after its request was at the port (the queue
  head at t+5 at the earliest, the commit one cycle after the pick), and before its
  response and its snoops leave the port,
* no two commits of the line take the same cycle,
* applied to the outcome table from an absent line, the order gives each host exactly
  the responses and snoops that it received for the line, in the order received,
* every snoop of one commit carries the same snoop ID.

The model searches the orders depth first and accepts the first that explains every
response and snoop, so a race that the specification leaves open passes in either
order. A snoop for the wrong commit, of the wrong kind, or out of order against its
host's responses leaves no order and fails the line, with the furthest point that
any order reached. A search of more than 2^19 states is reported as a failure, not
skipped. The bound of 6 cycles is the earliest commit that the ports allow, so where
requests overlap widely another order may explain a wrong outcome.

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

A record on a coherent extent, and an eviction record, gives the commands of the
outcome table instead of one command. The capture model applies the records in log
order to a filter that starts empty, so an owner's write-back is expected ahead of the
commit's own access, an eviction of an owned line gives one write of the line, and a
WB of a line that its host does not own and every EVC give none. An eviction record
must name host 0 and tag 0, its pick time must lie inside the capture, and its kind
may be 1 only after a host has gone fatal. The model does not follow fatal hosts or
failed write-backs through a capture, so a capture with either is reported as a
mismatch, and so is a coherent commit after a gap record.

A stop for a full region (cause 4) is not reached at the top level, because the smallest
region holds 2^22 lines of each channel on the large build and 2^24 on the small build.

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
   :widths: 24 9 7 60

   * - Test
     - Builds
     - Seed
     - What it checks
   * - replay_timing_seeds
     - both
     - 61
     - a capture of at least 21,000 commits on the large build and 6,000 on the small
       one, with writes, masked writes, poison, unmapped requests, every host writing one
       line in one cycle and reads of lines that other hosts wrote, and the log of every
       channel against its AXI order; then three replays under timing seeds that change
       host gaps, response credits, memory latency and AXI back-pressure, each with the
       captured AXI order, the captured response of every request, done and no divergence
       (DR4, DR7)
   * - replay_diverge_mismatch
     - both
     - 62
     - one host changes one request past half of its stream and holds it until the
       channels wait; the divergence record (cause 0), the interrupt, the AXI order up to
       it, every request answered, and a later start clearing the record
   * - replay_diverge_timeout
     - both
     - 63
     - one host stops sending with REPLAY_TIMEOUT 1,500; the record (cause 1) names the
       channel whose record waited longest, 1,492 to 1,750 cycles after that channel's
       last command
   * - replay_diverge_gap
     - both
     - 64
     - a best-effort capture whose ring fills while only first-class hosts are granted;
       the log against the capture (gap records, lost counts, TRACE_DROPPED and
       TRACE_RECORDS), then a replay that presents the commits before the first gap in
       order and diverges there (cause 2)
   * - replay_start_refused
     - both
     - 65
     - a start refused with TRACE_BASE 0, a read outstanding, an extent add busy, capture
       armed, running and flushing, a log read outstanding and LOG_RESERVE 0;
       REPLAY_STATUS gains refused alone, the record and the log stay untouched, and a
       start on an idle pool is taken
   * - replay_host_fatal
     - both
     - 66
     - a host goes fatal while a channel waits for its record; the divergence (cause 3)
       within 12 cycles on the lowest such channel, the other hosts finishing in live
       mode, and the restart of the port (DR19)
   * - replay_triggered_cut
     - both
     - 67
     - a host trigger under load; pre-cut commands ahead of every post-cut one on each
       channel, TRACE_RECORDS equal to the post-cut commits, the start record's cause and
       cut time, then the pre-cut requests sent again in live mode and a replay of the
       post-cut streams (DR21)
   * - replay_flush_and_arm
     - both
     - 68
     - a start while the flush is held at memory is refused; during replay an arm sets
       TRACE_STATUS.refused alone and writes no log, and a start sets
       REPLAY_STATUS.refused alone (DR20)
   * - replay_reset_mid_run
     - both
     - 69
     - rst_n in mid-replay, an access on every port in the first cycle out of reset, every
       trace and replay register at its reset value, live traffic, then a new capture and
       replay
   * - replay_credit_kinds
     - both
     - 70
     - the message model's counterexample MS-1: each host's read is logged behind the other
       host's write, and the replay with allowances of one sends reads at once and writes
       400 cycles later (DR16); the small build has one channel and runs it without the
       cross-channel order
   * - replay_abort
     - both
     - 71
     - an abort in mid-replay clears active without done, diverged or a record, and every
       request is answered in live mode
   * - replay_log_slverr
     - both
     - 72
     - a log read answered SLVERR in mid-replay on one channel; cause 4 at the line the model
       predicts, the channel's commands equal to the log up to the line before, the other
       channels in live mode, every request answered once and IRQ MEM_ERROR (DR23)
   * - replay_log_decerr
     - both
     - 73
     - a log read answered DECERR with zero data, then one whose data decodes as start
       records; cause 4 at each line, no record skipped and no mismatch (DR24)
   * - replay_log_poison
     - both
     - 74
     - a log read answered OKAY with RUSER 1 gives cause 4; a poisoned line past
       REPLAY_LENGTH gives done and no divergence (DR24)
   * - replay_damaged_spill
     - both
     - 75
     - two captures of one set of streams under two timing seeds, the second losing one
       spill write; TRACE_STATUS.damaged and TRACE_DAMAGED against the model, memory keeping
       the first capture's line, and a replay that diverges there with cause 4 (DR25)
   * - trace_damaged_kept
     - both
     - 44
     - the lowest failed spill line is kept, an arm stopped before its start keeps it, the
       start of a host-triggered capture clears it, and reset clears it (DR25)
   * - replay_stop_before_marked
     - both
     - 76
     - a log whose last line holds the last commit and the stop record, with the region line
       after it answered SLVERR and held at memory, replayed ten times with the last commit
       sent from 4 cycles before to 5 cycles after that answer; each replay is done with no
       divergence and IRQ MEM_ERROR, with the model's commit count, the captured AXI order
       and every response as captured (DR24)
   * - trace_damage_lowered
     - both
     - 45
     - two spill writes of one channel answered with errors, the B of the lower line held
       until the higher one's has been taken; TRACE_DAMAGED and TRACE_STATUS.damaged against
       the model after each B, the log and IRQ MEM_ERROR (DR25)
   * - trace_spill_write_waits
     - both
     - 46
     - the B of region line 0 of one channel held at memory while saturated hosts make it
       spill 4096 more lines; the spill write of line 4096 reaches memory only after that B,
       no host command reaches memory while the full ring waits, and after the release the
       log against the AXI order, every request after the cut logged, no record lost, four
       records a line in TRACE_SPILLED, and TRACE_STATUS and the counters against the model

Capture rule tests
------------------

Each counterexample of the capture-rule model that no other test places has a directed
test. Times are taken at the AXI ports, and the bounds come from the latency tables of the
specification. Every test checks AXI order, every response and the log against the AXI
sequence with the reference model, and checks that its case was placed.

The other counterexamples of the protocol models are placed as follows: HZ-1 to HZ-3 by
the hazard bench, MS-1 by replay_credit_kinds, MS-2 by credit_shares and
saturate_one_channel, MS-3 by release_race, CR-1 by trace_same_cycle_pair, CR-4 by
trace_write_read_back and CR-5 by capture_rule_filter, whose held heads must wait for
the R or B of X and not only for its issue.

Note that capture_rule_strict_issue holds its commands at the memory model's AR and AW,
which is behind the hazard unit. The hazard unit has issued the command committed under
the rule before the second command is woken, so the order at AXI is kept by the
tracker's issue queue. capture_rule_strict_wake keeps twelve commands committed under
the rule waiting behind the held one, more than the tracker's issue stage takes, so that
they still wait in the hazard unit when the live command is woken and strict issue holds
it there (``edg_hazard_sva.c_strict_holds_wake``).

.. list-table::
   :header-rows: 1
   :widths: 24 9 7 60

   * - Test
     - Builds
     - Seed
     - What it checks
   * - capture_rule_commit_compare
     - both
     - 81
     - a host's second request to a line two cycles after its first, and another host's head
       of that line one cycle after the pick, while capturing; neither is granted before the
       first's R or B, and a head of another bucket goes at the unloaded latency (CR-2)
   * - capture_rule_filter
     - both
     - 82
     - heads of the same line, of the same filter bucket (pool line XOR 0x4008) and of
       another bucket two cycles after a pick; the first two wait for the R or B, the third
       and a witness head go at the unloaded latency (CR-3)
   * - capture_rule_two_drops
     - both
     - 83
     - a read and a write of one bucket answered in the same cycle; later heads of both lines
       go at the unloaded latency while capture runs (CR-6)
   * - capture_rule_start_drain
     - both
     - 84
     - a command picked three cycles before a host-triggered start, with post-cut heads of
       its line and of another bucket waiting; no host command appears before its R or B
       plus a pick, and the log equals the AXI sequence (CR-7)
   * - capture_rule_strict_issue
     - both
     - 85
     - two commands committed under the rule, a stop, then a second command to the first
       line picked in live mode while the memory model holds AR and AW; the command
       committed under the rule is presented first, and the log equals the AXI sequence
       (CR-8)
   * - capture_rule_strict_wake
     - both
     - 86
     - one command passes held AR and AW, twelve reads of other buckets commit under the
       rule and wait behind it, and after a stop a second command to the first line is
       picked in live mode; the first command's R or B wakes it while the reads still wait,
       the reads issue in commit order and the woken command after all of them, and the
       log equals the AXI sequence (CR-8, for a read and for a write)

Known failures
--------------

A run that fails for a known reason stays in the list, and
``dv/tests/known_failures.txt`` gives its test, build, expected error and reason,
one run to a line. The expected error is a regular expression between slashes. It
is matched against every error line of the run and names the one check that is
expected to fail, such as the message of a figure check.

``make test``, ``make coverage`` and the gate-level runs report a listed run as
known, and do not fail on it, only if the run ends on its own finish report and
every error it reported before that report matches the expected error. The report
must also count as many testbench errors as were matched, and no model errors. Any
other error, a failed assertion of a bound checker, the cycle watchdog, the time
limit, a crash or a missing finish report fails the run, and the runner prints
the first error that does not match. A listed run that passes is reported as such.
An entry without an expected error, or one whose expression does not parse or
matches an empty message, fails the target.

Verilator stops a run at its first error unless told otherwise, so the coverage
runs raise that limit and a listed run reaches its finish report there as in the
simulator. A run that prints an error line fails even when the testbench reports
it passed.

Two runs are listed.

.. list-table::
   :header-rows: 1
   :widths: 18 8 24 50

   * - Test
     - Build
     - Expected error
     - Reason
   * - single_host_rate
     - small
     - ``single_host_rate: one host alone reached [0-9.]+% of its ceiling``
     - The ceiling is set by the tracker entries that one host may hold beside the other
       host's reserve, LOG_RESERVE and EVICT_RESERVE, and the host stays below the 97%
       threshold. The shared test of the tracker may refuse the host for a few cycles
       while shared entries are free, as the Trackers section of the specification
       allows, and the ceiling leaves this out. The entries, the ceiling and the share
       reached are given in ``dv/tests/known_failures.txt``.
   * - fairness_four_heavy_long_reads
     - large
     - ``fairness_four_heavy_long_reads: host [0-9] served [0-9.]+ against a weighted share of [0-9.]+, [-+][0-9.]+%``
     - At a memory latency of 150 the four hosts of weight 8, held by their 128 tags, need
       more of a channel's entries than LOG_RESERVE and EVICT_RESERVE leave to the hosts.
       The entries then bind, their allocation follows no weight, and the hosts of weight 1
       take what the others lose. The figures are given in ``dv/tests/known_failures.txt``.

Runs outside CI
---------------

CI runs a test on both builds wherever the builds differ in what it checks, and
always where its check depends on the number of hosts, channels, trackers or log
records. Where they do not differ, CI runs the test on one build, and the other
build's run is kept with its seed and cycle limit in ``dv/tests/other_build.txt``,
which ``make test-other-build`` runs. Coverage counts these runs as well. The target
measurements run in CI on the large build.

.. list-table::
   :header-rows: 1
   :widths: 20 10 7 63

   * - Test
     - Build
     - Seed
     - Reason
   * - extent_refusal_order
     - large
     - 24
     - The commands, and the requests that check that no refused command changed a
       map, name hosts 0 and 1 and lines of channel 0 only, which the small build has
       as well, and the other hosts of the large build stay idle. The order in which
       the extent table refuses a command does not depend on the number of hosts,
       channels, trackers or log records, so the run of the small build in CI checks
       the same.

Unit benches
============

``make test-unit`` runs the benches of the Makefile's ``UNIT_BENCHES`` list, and
``UNIT=name`` runs one of them. Each bench checks its unit against a model of its own,
with the bound checkers of the unit compiled in, apart from the RAM benches. Names in
quotes are the bench's own names of its cases and phases, and the other names are the
tasks or comments of the bench.

.. list-table::
   :header-rows: 1
   :widths: 16 20 64

   * - Bench
     - Top and folder
     - Cases
   * - hazard
     - ``tb_edg_hazard``, ``dv/unit/hazard``
     - "reset from an arbitrary state", "three same-line grants behind an in-flight
       entry" with the completion at offsets -1 to 4, "same-line grant with the
       predecessor completing" on both ports at offsets -1 to 2, "two completions in one
       cycle" alone and with successors in H2 and H1, "live order with a held head",
       "strict entries in commit order ahead of a later woken entry", "exit from strict
       issue", the model's counterexamples "HZ-1", "HZ-2" and "HZ-3" with "HZ after" on
       both ports, "delayed wake" on both ports with a grant of X or Y at offsets -1 to 2,
       "order tail left on an entry that moved to the wake list", "woken entry ahead of a
       new ready entry", "new entry takes the port after a burst of woken entries",
       "arbiter ready bounds the issue backlog" and "random traffic on few lines" with a
       reset under traffic halfway
   * - arbiter
     - ``tb_edg_arbiter``, ``dv/unit/arbiter``
     - random live traffic, a reset under traffic, replay gate phases, first-class traffic
       everywhere, capture phases under random traffic with half of them across the wrap of
       the time base, all with coherent heads, victims, evictions and walk steps of random
       rates, the directed capture cases case_consecutive_picks, case_same_cycle_heads,
       case_write_then_read, case_hold_young, case_hold_young_pair, case_drain with and
       without an early stop, case_late_precut, case_stop_pick and case_collisions, the
       filter cases case_evict_pace, case_evict_entry_limit, case_evict_capture_rule,
       case_slot_hold (DR32), case_walk_alternation, case_replay_evict and
       case_capture_walk, case_owed_round (a weight-8 host asking for less than its share
       takes every line it asks for beside saturating weight-1 hosts, and hosts starting at
       once after an idle spell pause the owed round), case_owed_satisfied_first (a light
       host that is satisfied wins the owed round against a heavy host owed by its open
       level whose turn it is, DR39), then weighted shares within 3% without noise, with
       noise and with the log requester, the hosts' satisfied and owed flags of a share
       account of one channel against the model in every cycle, and every kind of grant (first class, log, replay, strict and
       logged) and every filter case at least once
   * - ingress
     - ``tb_edg_ingress``, ``dv/unit/ingress``
     - no credit before the map clear ends, five cycles from the port to the queue head,
       random traffic with map writes and stalls, back-pressure with full queues, the
       full-link-rate phases (one channel with reads popped late and at once, writes, and
       both, then every channel), one channel with a slow arbiter, capture triggers under
       map writes, "answers between requests" with data into the owner slots, "owner slot
       at the answer", the decode outcome of every opcode (RDS, RDO, WB and EVC enqueued on
       coherent extents only, WB and EVC passed on a releasing entry, ERR 1, 2, 3 and 6),
       neighbours on one line in one queue, unmapped requests only, each fatal cause
       (credit overflow, unknown opcode, busy tag, the 129th outstanding request, link down
       with a restart refused while it lasts, response credit overflow, response timeout),
       the answers of cause 8 ("answer to no snoop", "second answer in the next cycle",
       "second answer later", "answer to an entry beyond the trackers", "answer with its
       snoop", "answer to a channel beyond the build") and of cause 9 ("answer without data
       to a snoop expecting data", "answer with data to a snoop expecting none"), "snoop
       outstanding at a fatal cycle" and "answer to a snoop from before the restart", the
       snoop timeout at 1, 2, 3, 7 and 40 cycles with answers at the limit and an
       unanswered snoop fatal within its bounds, a limit of 0, no trace region, lower
       allowances, traffic after the restarts, link down during the map clear, and a port
       without the filter (plain_port)
   * - tracker
     - ``tb_edg_tracker``, ``dv/unit/tracker``
     - both builds' entry counts (64 and 192) side by side with the filter and 64 entries
       without it, each through the phases "idle latency", "full rate", "one host", "issue
       gaps", "back-pressure", "entries exhausted", "reserve and cap", "spill writes", "log
       reads", "log mixed", "log reserve limit", "log every entry", "shared pool" and "no
       log reserve" with EVICT_RESERVE in the reserve sum where the filter is built, then a
       reset in mid-traffic and "after reset", beside the coherent bench below
   * - tracker, coherent
     - ``tb_edg_tracker_coherent_bench`` in ``tb_edg_tracker``, ``dv/unit/tracker``
     - the small build and channel 2 of the large build side by side, each with "write-back
       before a read" with the answer poisoned and not, "RDS of an owned line", "RDO of an
       owned line", "WRM of an owned line", "RDO of a shared line", "RD of a line the
       requester owns", "WR drops the owner's data", "WR of a shared line", "eviction with
       holders", "eviction with an owner", "eviction without holders", "eviction with a
       failed write-back", "poison eviction", "fatal owner", "WR to a fatal owner's line",
       "lost line read", "lost line written", "failed write-back then poison", "failed
       write-back before a masked write", "WB that lands", "stale WB", "EVC", "owner
       slots", "owner slot order", "strict issue" against live mode, "eviction reserve"
       with EVICT_RESERVE 0 and 2 and "snoop backlog", in which released snoops wait for
       one host while later ones are released, every snoop, memory command and response
       against the outcome, and every entry free at the end
   * - tracker_ready
     - ``tb_edg_tracker_ready``, ``dv/unit/tracker``
     - the formal, small and large builds' entry counts (4, 64 and 192) side by side, each
       with lone snoops on an idle channel, "full rate", "slow staging", "withheld
       credits", in which host 0's snoop queue fills while the other hosts keep moving,
       "oldest first", in which every move must go to a host whose listed head was the
       oldest in the cycle before when such a host holds a staging credit, "tags short at
       random", in which the first group of hosts short of tags or with a snoop listed is
       picked first and pauses after 8 picks while another host waits, "host 0 short of
       tags" with host 0 alone in the group, and "one host" with snoops between responses of
       one cycle, every host's responses and snoops against the reference order of the ready
       list and every move against the group rule
   * - response
     - ``tb_edg_response``, ``dv/unit/tracker``
     - "full rate" with a quarter of the messages snoops, "throttled", the 129th response
       credit, "response timeout" for a waiting response and "snoop timeout" for a waiting
       snoop, three staged snoops leaving one per response credit, "snoops and responses of
       one queue" in their staging order, "fatal under traffic", "fatal host 0", "restart",
       then a reset in mid-traffic and "after reset"
   * - filter
     - ``tb_edg_filter``, ``dv/unit/filter``
     - a bench of 4 sets, 2 ways and 4 hosts and one at the small build's size side by
       side, each with "every row of the outcome table", the DR27 cases of an RDS, RDO and
       WR to the victim line and the races of an RDS and RDO with an eviction one and two
       commits after the miss, "commits to one set and one line" one to three cycles apart,
       "a slot is reserved by every earlier grant and kept until the eviction completes",
       "victim buffer full and the per-host slot hold" (DR32), "replacement pointer and
       lowest free way", the pointer of a set emptied by EVCs with and without start walks,
       a walk of each reason alone and with commits racing, the two fatal walk cases "fatal
       walk: shared lines cleared, owned lines lost and poisoned" and "fatal walk: readers
       of lost lines and a poison eviction", "walk paused for a slot", "release walk held
       while replay is active", "reset in the middle of a walk" and eight random streams,
       every plan and state against the C model of the filter and every cover point of the
       bench hit
   * - extent_table
     - ``tb_extent_table``, ``dv/unit/control``
     - the map clear after reset, random lookups and commands with coherent adds and
       releases before and after a trace region is set, each walk reported by the channels
       after random delays, a release drain held by one slow request, a coherent release
       step by step (coherent_release_steps) and the refusal order of every command
       (refusal_order), a reset in mid-traffic and the clear again, a reset at each step of
       a coherent release, with every command status at least once, then a command refused
       in the cycle an add's map write and a release's drain end (refusal_at_end), and a
       table without the filter that refuses every coherent add (plain_build)
   * - qos
     - ``tb_qos``, ``dv/unit/control``
     - the large and small builds side by side, each with random grants against the bucket
       model, the floor from zero rates and a refill at the largest rate, the floor from
       fractional rates, second-class service that must not outlast the min floor on a
       random host and channel, and a reset in mid-traffic, with every load class at least
       once; the hosts' share account against a model of its rules, with the satisfied and
       owed flags compared in every cycle under random weights and grants, each host idle
       and each host taking every grant in turn, and round robin by weight, and the bench
       fails unless every host was satisfied, owed and neither, and every level reached
       both limits (DR39)
   * - regs
     - ``tb_regs``, ``dv/unit/control``
     - the large, small and formal builds and the large build without the filter side by
       side, each with an access held in reset, the reset values with BUILD and
       EVICT_RESERVE as the register table lists them, status inputs with each walk reason
       and host on each channel alone and the lowest busy channel first, the damage of each
       channel, random accesses with strobes, commits, the trace fields taken with the arm
       and byte by byte, reads of command registers, unmapped words, the time base, extent
       command and restart pulses, the interrupts and their enables, a failed log read of
       each channel, an event in the access phase of its clearing write, the counters,
       error logs and host status, the filter counters and STATUS.clearing, an
       EVICT_RESERVE written as 0 passed on as written, the filter registers unmapped
       without the filter, and a reset in mid-traffic and in the access phase of a write,
       and beside them a saturating and a wrapping counter against their models
   * - logger
     - ``tb_edg_trace_logger``, ``dv/unit/logger``
     - "short lossless capture, partial last line", "commit in the stop cycle and a full
       last line", "immediate start in the arm cycle, urgent level 0", "lossless capture
       wrapping the ring many times", "lossless hold with a slow spill", "lossless hold
       kept through the flush", "best effort with a slow spill: drops and gap records",
       "best effort stop waiting for room behind a gap", "record limit", "record limit
       with drops in best effort", "region full with a small region", "capture, then
       replay with R data out of order", "replay reads stop at the end of the region",
       "every ring user at full rate, replay abort under a new capture", "reset in mid
       capture, then a clean capture", "time base wrapping during capture", "failed log
       reads: padding, start records, OKAY with poison", "failed spill writes, the
       damaged line replayed, the damage kept over an arm", "a failed spill write held
       past half the index space" and six rounds of "random capture and replay", with
       eviction commits and poison evictions among the commits of the random captures
   * - replay
     - ``tb_edg_replay_sequencer``, ``dv/unit/replay``
     - channel 2 of the large build and the one channel of the small build side by
       side, each with "random hosts", "one host back to back", "two hosts alternating",
       "runs of one host", the half-rate throughput of one host, alternating and random
       hosts, "length below the log", "stop before the length", "length zero", "stop as
       the first record", "opcode mismatch", "line mismatch", "timeout, no head",
       "timeout 20, head waiting", "timeout 1, head waiting", gap records and reserved
       record types 5 to 7, "fatal host", "inactive host", "fatal host, head matching",
       causes 0 and 1, 1 and 3, and 0 and 3 together, aborts one and two cycles after
       the first record and in mid-replay, starts after an abort and after a reset,
       "marked line of padding", "marked line of start records", "marked line of commit
       records", "marked first line", "marked line after empty lines", the length and a
       stop ending before a marked line, 60 random replays and a start after them,
       "evictions among random hosts", "evictions among one host", "evictions only",
       "eviction line mismatch", "eviction kind mismatch", an eviction record with no victim
       (cause 1), "evictions with host 0 down" (cause 3) and records waiting for the end of
       the replay start walk, with every outcome of a replay at least once
   * - trace_control
     - ``tb_edg_trace_control``, ``dv/unit/trace_control``
     - test_immediate, test_refusals (every arm refusal), test_host_trigger,
       test_range_trigger, test_simultaneous, test_window (across the wrap included),
       test_stop_edges, test_flush_and_lost, test_damaged, test_replay (each start
       refusal alone, a walk, a waiting victim and a taken victim slot among them, done,
       simultaneous divergences and abort), test_reset and test_random with the filters
       busy at random, with each start and stop cause at least three times
   * - ram
     - ``tb_edg_ram``, ``dv/unit/ram``
     - random writes and reads of the eight arrays of the design's shapes (map, ring,
       strip, wide and deep single-port, buffer, bank and table dual-port) against
       reference arrays over 20,000 cycles, on the behavioural RAM
   * - ram_macros
     - ``tb_edg_ram``, ``dv/unit/ram``
     - the same over the ASAP7 macro models, and each array's macro shape and count
       against the shape of least area, with every macro model in use

The hazard bench places the counterexamples HZ-1 to HZ-3 of the hazard model. Some
cases are reached only in a bench. The trace logger bench reaches the full-region stop
(cause 4), a spill write held for the B of an earlier one, a second marked line and a
failed spill write below the damaged line already kept, and the replay bench a channel
that is done while a marked line waits behind its last record.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` at the formal
build's sizes (two hosts, four trackers, filters of two sets of two ways), each over a harness that leaves the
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
     - k-induction, unbounded (k = 1), in one task for each host; a bounded
       search of depth 16 of both hosts together supplies counterexamples;
       cover of depth 24; with COHERENT 0 throughout
     - T1 a busy tag accepted, T2 an offered tracker entry left in the free
       pool, T3 an ERR answered without popping its queue entry, T4 an ERR
       with the tag of the request behind it
   * - order
     - two grants to one line reach AXI in grant order, each after the earlier
       one has completed, in live and strict issue, with completions in any
       order the AXI rules allow
     - k-induction, unbounded (k = 4), once with COHERENT 1 and the snoop
       sequencer idle and once with COHERENT 0; a bounded search of depth 14
       supplies counterexamples; cover of depth 22
     - O1 no match against the grant in H2, O2 a strict command held as if it
       had a predecessor, O3 a command presented ahead of the one waiting in
       the tracker's queue
   * - wait
     - a second-class requester that is a candidate in every cycle is granted
       within B deficit-round grants to others, B being the sum over the other
       weighted requesters of (2 x W - 1), and within B + 8 x (B + 1)
       second-class grants to others, owed and deficit-round together; a
       first-class one is granted within NUM_HOSTS first-class grants to others
     - k-induction, unbounded (k = 2), with COHERENT 1, the filter's inputs free
       and the owed flags free, so that the bound holds for any share account; a
       bounded search of depth 12 with weights of at most 3 supplies
       counterexamples; cover of depth 22, which reaches both bounds
     - deficit_uncapped, pointer_kept, first_class_frozen, owed_pause_never,
       owed_pause_late
   * - replay
     - a presented record whose named host's head matches is granted within
       the bound of the specification, otherwise the channel diverges within
       REPLAY_TIMEOUT + 1 cycles, and a replaying channel never keeps its gate
       closed without a record for more than 3 cycles while the log offers a
       line, and once a record is presented an eviction is granted only for
       the victim that the record names
     - PDR, unbounded, with COHERENT 1, coherent heads, and victim slots,
       victim offers and walk steps free; a bounded search of depth 10
       supplies counterexamples; cover of depth 12
     - gate_shut, timeout_stuck, done_gate_kept, evict_gate_open an eviction
       granted for a victim that the record does not name
   * - ownership
     - in the set RAM and the victim buffer of one channel's filter an owned
       line has exactly one holder, a set holds a line in one way at most, and
       a line is never in a way and in the buffer at once; for a free watched
       line, what F2 reads of it, the plan of each of its lookups and the
       sequential state equal the outcome table applied one commit at a time,
       and that state never has an owner and another holder
     - state form unbounded, k-induction at depth 2 over every line value;
       watched line bounded, depth 11, with lines of a small range (see
       below); cover of depth 14
     - rdo_keeps_holders an RDO that keeps the other holders, f3_forward_off
       the forwarding of the set word from F3 turned off, victim_owned_kept a
       victim-buffer update that keeps the owned bit when a reader is added
   * - snoop
     - every snoop at the port is taken back by at most one answer, delivered
       to the tracker entry that waits for it with the kind that the snoop
       expects, or is counted as answered when its host becomes fatal; an
       answer of the right kind to an outstanding snoop is delivered in the
       next cycle, one that names no outstanding snoop makes the host fatal
       with cause 8 and one of the wrong kind with cause 9; a tracker entry
       waits for a host exactly while a snoop that its plan sent there is
       neither answered nor counted, and loads its own command only when no
       host owes it an answer; a snoop pushed by the tracker leaves its host
       port at most once, with its opcode, snoop ID, line and answer fields,
       and never after its host has become fatal; the responses and snoops of
       one (channel, host) pair leave in the order in which they became ready
     - PDR, unbounded, for one host's ingress with a free host and a free
       snoop source, and for one channel's tracker snoop side with a free
       answer source; a bounded search of depth 10 for the ready lists and
       the response return of two channels and two hosts, which also gives
       the counterexamples of all three parts; cover of depth 16
     - answer_twice, cleared_at_send, kind_unchecked, flush_kept a fatal
       host's snoops left outstanding, fatal_not_counted, pending_at_push,
       snoop_kept, staged_twice, snoop_lost, mark_ignored

Each task of the tag proof follows the requests of one host. The other
host's ingress is replaced by a free driver that only keeps opcodes legal, so
it presents any head, write data, error response and fatal state, which
includes everything the real ingress can do. The task takes as given the
channel invariants that the order proof proves for any arbiter that keeps the
allocation contract (the free list, the grant and the hazard pipeline), and it
proves its own invariants of the ingress tag table, the tracker entries, the
response queues and the harness's outstanding set together with the property,
so that the induction closes at k = 1. The bounded search and the cover run
use both real ingress units. The cover run reaches all eleven covers of the
harness, a read answered with DATA and a write answered with CMP among them,
by step 22.

The tag, order, wait and replay proofs run with the filter in the design but
leave coherent sharing to the ownership and snoop proofs. The tag proof runs
without the filter, so snoop answers on the request lane, the answer checks,
fatal walks and the snoop-held end of clearing are outside it. The order proof
keeps the snoop sequencer idle, so coherent commits, evictions, snoops and owner
slots are outside it, and its lemmas name the sequencer's internal registers.
The replay proof's filter stand-in makes only start walks that end at once and
fatal walks, and its gate check reads the arbiter's own victim-slot and
walk-step terms. The replay proof runs PDR, which needs about 80 to 95 s of
processor time with coherent heads, where k-induction at k = 12 took about
250 s. The witness converter stops with an error on every ABC trace of the
replay harness, so the replay proof has its own bounded search for the planted
faults, whose depth of 10 exceeds the deepest of them (step 6).

The inductions of the tag, order and wait proofs stay with Bitwuzla. The tag
proof's single induction step took longer with Yices and Boolector, and PDR
was far slower on the tag, order and wait proofs, whose lemmas already make
k-induction close at a small depth while PDR has to find its own invariant
for each assertion.

The ownership proof drives one filter (FILTER_SETS 2, FILTER_WAYS 2,
NUM_HOSTS 2, two channels) from free grants, fatal hosts, walk starts,
completions and reverse-map writes. Its assumptions are those of the
interfaces: no grant while the sets are cleared after reset, requests from RD
to EVC only, no grant in the cycle that a walk step has asked for, an RDS or
RDO only while its host has a free victim slot, an eviction only of the line
that the buffer offers, a completion of exactly one eviction in flight, and a
walk of each source only once the last one of that source is done.

The state form (one holder for an owned line, one place for every line) is
proved unbounded by the ``prove`` task, which leaves the watched-line
reference out and puts no limit on the line values. Its k-induction closes at
depth 2 with lemmas, which are assertions of the harness proved with the
property:

* nothing is in flight, and every slot is free, while the sets are cleared;
* a walk step is asked for every other cycle, only in the step phase, and
  never after the last set has ended, so the walk's set is the same in F1 and
  F2;
* the set word in F2 equals the set RAM after the write of the op in F3;
* the victim hits of a commit in F2 are exactly the victim slots of its line;
* a commit in F2 holds a slot exactly when it is an RDS or RDO, and an
  eviction holds none;
* every slot held by a lookup in F1, F2 or F3 is reserved, and no two lookups
  hold one slot;
* the victim order lists distinct victims, the offer is valid exactly when it
  is not empty, and the slot of an eviction in F2 or F3 is a victim that is no
  longer listed.

The watched line is followed by a reference that applies the outcome table,
with the rules for fatal hosts, in lookup order. The reference leaves snoops
to a fatal holder that does not own out of the plan and keeps the snoop of a
fatal owner in it, as the filter plans them. It takes two decisions from the
filter: which line a miss into a full set makes a victim, and which
qualifying line a walk step takes. It checks that such a victim is the line
in the named set and qualifies for the walk, and that a step which finds the
watched line qualifying takes some victim. The replacement pointer and the
walk's order are therefore not proved here, and are left to the filter
bench. The reference is checked by the ``bmc`` task only, at depth 11 from
reset, which covers a miss into a full set, the victim's eviction and a walk
step but not a thrash of both sets. It draws every line from 16 values (the
set bit, two tag bits and the lowest extent bit free), which is more lines
than a set and the buffer hold together. k-induction with the lemmas above
fails on the reference (``a_evicted_from_buffer``), which would need lemmas
that tie the reference's state to the filter's. The planted faults run on
the ``bmc`` task.

The same state properties are concurrent assertions in the filter's bound
checker (``a_way_written_once``, ``a_victim_one_owner``, ``a_victim_once`` and
``a_way_not_victim``, beside ``a_way_written`` and ``a_line_in_one_place``),
so they run in the filter bench and in every top-level test. Two of the
lemmas are there as well (``a_hit_is_victims`` and ``a_victim_order``), beside
``a_insert_reserved``, ``a_evict_victim`` and ``a_release_reserved``.

The snoop proof has three parts, which meet at the tracker's snoop push and
at the host port. The port part runs the real ingress of one host with its
queues, write-data banks and error queue left free, so requests can make the
host fatal for any cause in any cycle. Snoops are sent with any ID of the
build that does not await an answer, and the host sends any message in any
cycle. The tracker part runs the snoop side of one channel with the owner
slots, and takes as given that each coherent commit is planned once after
its grant and before it reaches the issue register, that an entry is granted
again only after every answer, and that an answer comes once for a snoop
pushed to its host.

The link part runs the ready lists of two channels and the response return
with the staging FIFOs and port registers of two hosts (TRACKERS 4). It
takes the tracker part's results as given: a snoop is pushed only with room
in its snoop queue, to a host that is not fatal, and again for the same
entry and host only after its answer or after the host has become fatal.
The fatal and active flags of each host are free under the rules of the
ingress. A host stops being active only by becoming fatal, and a fatal host
restarts only once every response tag is released and no snoop to it is
held in a snoop queue, a move stage or staging. The walk is taken as done at
once, which lets a restart come as early as possible. The part shows that a
snoop leaves a port only with an ID pushed to that host and not yet sent,
and that a fatal host is sent none of the snoops pushed before its fatal
cycle. Because the tracker counts a snoop as answered on the same fatal
flag, the snoop that is dropped is the one that is counted. The tracker
part's assumption on answers follows from this part and the port part, and
so does the port part's assumption on the IDs that are sent. A watched item
of one stream (a response or a snoop, chosen as it becomes ready) leaves
after every item of its stream that became ready before it and before every
later one. A snoop becomes ready behind the responses of its own cycle. The
harness gives the responses of each channel tags that carry the channel, so
a response's stream can be seen at the port.

The link part is a bounded search of depth 10, which covers a snoop that
becomes ready behind a response and leaves the port behind it. PDR had not
closed this part after 20 minutes. Its invariant would have to relate the
per-stream counts of the harness to the lengths of the ready lists, snoop
queues and staging FIFOs. No liveness is shown, so a snoop that is never
moved for lack of staging credits or host response credits is not found
here. A host that never answers is only caught by the snoop timeout
(cause 10), which, like the fatal walk, is outside the proof.

On a loaded machine the port part takes up to 17 s, the tracker part up to
6 s, the bounded search up to 90 s and the cover up to 60 s. The same
properties are concurrent assertions in the bound checkers of the ingress
(an answer checker bound to ``edg_ingress``), of the tracker snoop side and of the response return. The response checker
keeps each channel's staged items in push order and checks that an item
moved to the port register leaves the port in the next cycle with the same
fields, or is dropped only when the host is fatal. The ready lists' own
order is checked by the ready list checker.

The wait proof found a fault in the arbiter: a turn holder whose deficit was
cleared while first-class grants held the pointer still could start a fresh
turn in place again and again, so a second-class host waited past the bound.
The arbiter now ends such a turn and moves the pointer on, and the
specification states it (Arbitration).

Coverage
========

``make coverage`` builds the top-level testbench in Verilator with line, branch
and user coverage, once for the large build and once for the small build, and
runs every run of ``dv/tests/list.txt`` and ``dv/tests/other_build.txt`` on the
build it names, apart from the figure runs of Runs outside coverage. Each run starts from a random state with the bound checkers and
their assertions compiled in, as under ``make test``. A failed run fails the
target unless it fails as its line of ``dv/tests/known_failures.txt`` expects
(Known failures), and the report is written all the same. The coverage data of all runs of both builds is merged,
and every hit count is read from the merged data. Verilator returns 0 from ``get_coverage()`` and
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

A cover point that the top-level testbench cannot reach is excluded in
``dv/coverage_exclusions.txt`` with its reason. A point that can be reached but
that no run of the list hits yet is listed there as a known miss. A known miss
is reported and does not fail the target, the target fails once it is hit, and
the known-issues list of the README names it. Three points are excluded:

* ``edg_trace_logger_sva.c_region_full``, because the smallest trace region
  holds 2^22 lines of each channel on the large build and 2^24 on the small
  build (see Capture checks)
* ``edg_trace_logger_sva.c_clear_with_start``, because the start reaches the
  channels five cycles after the cut, never in the cycle of the arm whose clear
  it would meet, and a second arm is refused until the capture has stopped
* ``edg_trace_logger_sva.c_marked_after_marked``, because a replay diverges at its
  first marked line and every channel then leaves replay

No point is a known miss at present.

The host agents' random steps send no RDS, RDO, WRM or WR to a line that the host
owns, and the coherent replay tests start from an empty filter. The directed tests
coherent_owner_requests and coherent_replay_start_walk reach these rows of the outcome
table and a replay start walk that takes a step.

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
   * - ``fatal_cover.snoop_cause``
     - a port going fatal with each cause from 8 to 10
     - ``dv/tb/edg_coverage.sv``
   * - ``snoop_cover.kind``
     - SNP_INV to a holder, SNP_INV to an owner and SNP_DATA at a port
     - ``dv/tb/edg_coverage.sv``
   * - ``snoop_cover.answer``
     - SNP_ACK, SNP_DATA_ACK and SNP_DATA_ACK with poison taken at a port
     - ``dv/tb/edg_coverage.sv``
   * - ``outcome_cover.row``
     - every row of the outcome table (specification, Coherent sharing, Outcomes), judged
       by the opcode and the line as the filter finds it in F2, and counted when the plan
       that leaves F3 carries the row's snoops, with no fatal requester or holder
     - ``dv/tb/edg_coverage.sv``
   * - ``walk_cover.step``
     - a walk step in F2 for each reason (release, fatal host, capture start, replay start)
     - ``dv/tb/edg_coverage.sv``
   * - ``walk_cover.empty``
     - a walk that finds the filter and victim buffer empty and ends without a step
     - ``dv/tb/edg_coverage.sv``
   * - ``review_cover.dr27``
     - a commit to a victim line one or two cycles after the miss that made it, found
       by the forward of the insert into F2 or into F1
     - ``dv/tb/edg_coverage.sv``
   * - ``review_cover.dr28``
     - a commit under strict issue waiting for an owner slot
     - ``dv/tb/edg_coverage.sv``
   * - ``review_cover.dr29``
     - a WB passing decode on an entry in the releasing state
     - ``dv/tb/edg_coverage.sv``
   * - ``review_cover.dr30``
     - an RDS or RDO of a fatal host at the filter
     - ``dv/tb/edg_coverage.sv``
   * - ``review_cover.dr31``
     - a capture start walk taking an owned line
     - ``dv/tb/edg_coverage.sv``
   * - ``review_cover.dr32``
     - an RDS or RDO head held for its host's victim slots while another host's coherent
       head is picked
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
   * - ``edg_arbiter_sva.c_owed_wait``
     - a second-class requester granted after owed grants to others while it waited
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_arbiter_sva.c_replay_matched_granted``
     - a queue head matching its replayed record, granted in the next cycle
     - ``rtl/checkers/edg_arbiter_sva.sv``
   * - ``edg_extent_table_sva.c_release_drain``
     - the map write of a release
     - ``rtl/checkers/edg_extent_table_sva.sv``
   * - ``edg_extent_table_sva.c_coherent_release``
     - the second map write of a coherent release, after the walk
     - ``rtl/checkers/edg_extent_table_sva.sv``
   * - ``edg_filter_sva.c_walk_step``
     - a walk step reaching F2
     - ``rtl/checkers/edg_filter_sva.sv``
   * - ``edg_filter_sva.c_buffer_full``
     - every slot of the victim buffer taken
     - ``rtl/checkers/edg_filter_sva.sv``
   * - ``edg_filter_sva.c_insert_empty_set``
     - a line inserted into a set that holds no line
     - ``rtl/checkers/edg_filter_sva.sv``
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
   * - ``edg_replay_sequencer_sva.c_eviction_granted``
     - a replayed eviction record granted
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

Runs outside coverage
---------------------

The runs named in ``dv/tests/outside_coverage.txt`` measure the figures of the
documents. Their coverage runs reached no line, branch arm, cover property or
covergroup bin that the other runs of the same build missed, and together they
took 18% of the processor time of all coverage runs. The runs of
fairness_heavy_hosts, fairness_heavy_hosts_reads, fairness_heavy_hosts_long,
fairness_heavy_hosts_long_reads and fairness_four_heavy_long_reads were added
to the file later without that measurement, because they run the same task as
the other fairness runs with other weights and memory latencies. They are left out of
``make coverage`` and still run in the simulator under ``make test``, where each
figure is checked. The runner refuses a line of the file that names no run of
the test lists. A point that only one of these runs would reach shows as a miss
in the report, and the run must then be taken off the file.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Builds
     - Figure
   * - trace_logging_cost
     - both
     - the cost of lossless and of window-triggered capture (DR10)
   * - fairness_unequal_weights
     - both
     - weighted shares with unequal weights (DR9)
   * - fairness_no_ceiling
     - large
     - weighted shares where no host ceiling binds (DR9)
   * - fairness_read_only
     - both
     - weighted shares with RD only
   * - fairness_short_latency
     - both
     - weighted shares with RD only at memory latency 40
   * - fairness_long_latency
     - both
     - weighted shares at memory latency 150
   * - fairness_low_latency
     - both
     - weighted shares at memory latency 20
   * - fairness_short_latency_mixed
     - both
     - weighted shares with RD and WR at memory latency 40
   * - fairness_long_latency_reads
     - both
     - weighted shares with RD only at memory latency 150
   * - fairness_heavy_hosts
     - both
     - weighted shares with hosts of weight 8 held by their ceilings
   * - fairness_heavy_hosts_reads
     - both
     - weighted shares with hosts of weight 8 held by their ceilings, RD only
   * - fairness_heavy_hosts_long
     - both
     - weighted shares with hosts of weight 8 held by their ceilings at memory latency 150
   * - fairness_heavy_hosts_long_reads
     - both
     - weighted shares with hosts of weight 8 held by their ceilings, RD only at memory
       latency 150
   * - fairness_four_heavy_long_reads
     - large
     - weighted shares with four hosts of weight 8 held by their ceilings, RD only at memory
       latency 150
   * - isolation_p99
     - large
     - p99 read latency with seven aggressors (DR8)
   * - isolation_one_channel
     - large
     - p99 read latency with every aggressor on one channel (DR13)
   * - utilization_uniform
     - large
     - data beat use under uniform saturating traffic (DR8)
   * - single_host_rate
     - both
     - one host alone at full rate against its ceiling (DR22)
   * - read_latency
     - both
     - read latency through the block
   * - coherent_figures
     - both
     - RDS hit rate, RDO transfer latency and the miss rate into full sets

Mutants
=======

``make mutants`` checks that the unit benches catch faults in the RTL. Each row of
``dv/mutants/table.tsv`` is a deliberate test bug: one line of an RTL unit, drawn by
``dv/mutants/draw_mutants.py`` from a fixed list of operators, and changed in a fresh
copy of the repository, never in the design. The runner finds the line by its text when
edits above it have moved it, applies the change and runs the row's bench there. A
mutant is killed when the bench fails. The target fails on a mutant that survives, on a
line whose text is gone and on a copy that does not build. Every bench named in the table
also runs once on the unchanged copy, and the target fails when one of those runs fails,
because a kill then shows nothing.

The table has 70 rows, M01 to M72 without M21 and M23, of which 41 change control and 29
change data. M54 to M72 were drawn for the units of coherent sharing, with the commands
given in the table's header. A later draw passes over the lines that earlier rows hold,
so that it adds rows to a file that already has some. M55 was first drawn on a priority
search for the owner of a line, where a search for the highest holder survived because
an owned line has a single holder. The search became an OR of the holders' numbers, and
M55 was moved onto its condition. M62 was drawn on the slot read that holds back the issue
of a command. That read became a register loaded from the host pick, and M62 now drops the
inversion of the register.

M66 to M72 were drawn with these commands, in this order:

.. code-block:: text

   python3 dv/mutants/draw_mutants.py --count 2 --unit filter 'test-unit UNIT=filter' rtl/edg_filter_victims.sv
   python3 dv/mutants/draw_mutants.py --count 1 --unit extent_table 'test-unit UNIT=extent_table' rtl/edg_extent_reverse.sv
   python3 dv/mutants/draw_mutants.py --count 1 --unit filter 'test-unit UNIT=filter' rtl/edg_filter_walk.sv
   python3 dv/mutants/draw_mutants.py --count 1 --unit ingress 'test-unit UNIT=ingress' rtl/edg_ingress_snoop.sv
   python3 dv/mutants/draw_mutants.py --count 2 --unit tracker 'test-unit UNIT=tracker' rtl/edg_tracker_slots.sv

.. list-table::
   :header-rows: 1
   :widths: 8 28 8 48 8

   * - Mutant
     - Line
     - Kind
     - Change
     - Bench
   * - M66
     - ``rtl/edg_filter_victims.sv`` 243
     - control
     - ``insert_slot_f3 == slot_t'(s)`` becomes ``!=`` in the condition of a victim insert
     - filter
   * - M67
     - ``rtl/edg_filter_victims.sv`` 204
     - data
     - ``busy_extent_o = 1'b0;`` becomes ``1'b1``
     - filter
   * - M68
     - ``rtl/edg_extent_reverse.sv`` 76
     - data
     - ``ram_enable = 1'b1;`` in the clear of the reverse map becomes ``1'b0``
     - extent_table
   * - M69
     - ``rtl/edg_filter_walk.sv`` 165
     - control
     - ``if (kept < DEPTH)`` becomes ``<=`` in the walk queue
     - filter
   * - M70
     - ``rtl/edg_ingress_snoop.sv`` 143
     - control
     - ``set_i.valid && !flush_i`` becomes ``||`` in the set of an outstanding snoop
     - ingress
   * - M71
     - ``rtl/edg_tracker_slots.sv`` 125
     - control
     - ``if (release_hit[e]) held_q[e] <= 1'b0;`` sets the held bit instead
     - tracker
   * - M72
     - ``rtl/edg_tracker_slots.sv`` 116
     - data
     - ``wait_q[e] <= 1'b0;`` on a commit grant becomes ``1'b1``
     - tracker

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Bench
     - Mutants
     - Modules
   * - ingress
     - M01 to M04, M63, M64, M70
     - edg_ingress, edg_ingress_snoop
   * - extent_table
     - M05 to M07, M68
     - edg_extent_table, edg_extent_reverse
   * - qos
     - M08 to M10
     - edg_qos
   * - regs
     - M11 to M13, M41 to M43, M65
     - edg_regs, edg_regs_trace, edg_regs_filter
   * - arbiter
     - M14 to M17, M48 to M50
     - edg_arbiter, edg_arbiter_inflight, edg_arbiter_capture
   * - hazard
     - M18 to M20, M31, M53
     - edg_hazard_list, edg_hazard
   * - tracker
     - M22, M24 to M26, M51, M52, M60 to M62, M71, M72
     - edg_tracker_complete, edg_tracker_queue, edg_tracker_issue, edg_tracker_snoop,
       edg_tracker_slots
   * - response
     - M27 to M30
     - edg_response_host
   * - trace_control
     - M32 to M37
     - edg_trace_control, edg_replay_control
   * - replay
     - M38 to M40
     - edg_replay_unpack, edg_replay_sequencer
   * - logger
     - M44 to M47
     - edg_trace_pack, edg_trace_ring
   * - filter
     - M54 to M59, M66, M67, M69
     - edg_filter, edg_filter_victims, edg_filter_walk

A mutant listed in ``dv/mutants/survivors.tsv`` is not run. It is either proved
equivalent to the design, with the command of its proof, or waived with its reason,
and at most two may be waived. Four are listed, so the other 66 must be killed.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Mutant
     - Verdict
     - Proof or reason
   * - M17
     - equivalent
     - A loop bound one past NUM_HOSTS in the arbiter. ``dv/mutants/prove_equivalent.py``
       proved it equivalent with eqy on the arbiter at two hosts and four trackers (PASS,
       9,766 partitions). Each partition is tried first by a SAT check of depth 4 and
       then, if that does not decide it, by an SMT proof of the same depth.
   * - M22
     - waived
     - The load enable of a data-only register of the tracker's completion stage on the B
       side. Every reader is qualified by the valid bit captured beside it, so loading the
       register while no B arrives changes no output.
   * - M24
     - waived
     - The same load enable on the R side. The read-data buffer write and every completion
       use the captured valid bit.
   * - M69
     - equivalent
     - The guard of a write into the walk queue lets the index reach DEPTH, one past the
       last element, and a write past the end of an unpacked array has no effect.
       ``dv/mutants/prove_equivalent.py`` proved it equivalent with eqy on the walk unit at
       two hosts and two filter sets (PASS, 159 partitions).
