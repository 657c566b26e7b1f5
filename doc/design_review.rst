=============
Design review
=============

The architecture plan was checked against concrete failing cases before design work began (DR1 to DR10), again once the design was settled (DR11 to DR16), a third time for capture and replay before those units were built (DR17 to DR21), a fourth time for failed log beats and the log reserve once capture and replay were built (DR22 to DR25), a fifth time for the plan of coherent sharing (DR27 to DR32), a sixth time for the specification of coherent sharing before its RTL was written (DR33 to DR38), and a seventh time for the weighted shares, from the fairness runs of the large build (DR39 to DR42). The last two rounds were made by reading the plan and the specification only. Every case below held for the plan or the specification, and it was fixed as stated, except DR22, whose proposed change was dropped.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - Line X is in flight as youngest entry Z. A is granted at t and B at t+1, both to X. At t+2 A is in H2 linking to Z while B in H1 matches both Z and A, so Z could record B as successor, A would never be woken and B would pass A.
     - data corruption, hang
     - A match on the request in H2 takes priority, and the CAM entry that H2 links in that cycle is masked in H1.
     - * model case hazard_no_h2_priority (HZ-1)
       * dv/unit/hazard testbench, cases "HZ-1: three grants of an idle line back to back" and "three same-line grants behind an in-flight entry" at completion offsets -1 to 4
       * hazard_timing_top, three back-to-back same-line grants behind one in flight
       * order proof (make formal)
   * - DR2
     - Entry M (line L) completes in cycle t while request P to L is in H1 and matches M. M leaves with no successor, P links to M at t+1 and waits forever, and every later access to L chains behind P.
     - hang
     - H1 masks entries completing in its cycle. H2 re-qualifies the registered match and makes P ready if M has completed or completes in the H2 cycle.
     - * model cases hazard_no_requalify, hazard_no_dr2_fix and hazard_no_dr2_fix_h1_cycle (HZ-2, HZ-3)
       * dv/unit/hazard testbench, cases "HZ-2", "HZ-3" and "HZ after" on both completion ports, and "same-line grant with the predecessor completing" on both ports at offsets -1 to 2
       * hazard_timing_top, a second host's request to the line 70 to 130 cycles after the first, across the first's R or B
       * order proof (make formal)
   * - DR3
     - A channel queue has two free slots and the host holds two credits. The host sends to that channel every cycle. Requests in the ingress stages are counted nowhere, so credits keep returning and the queue overflows.
     - lost request, data corruption
     - Requests between capture and enqueue count against every channel queue of the host in the credit rule.
     - * saturate_one_channel, with the queue-overflow assertion of the ingress checker (a_queue_no_overflow)
       * credit_shares
       * model case messages_ingress_uncounted (MS-2)
       * dv/unit/ingress testbench, the one-channel phases at full link rate
   * - DR4
     - Capture gives a request tag 3. Under the replay timing seed tag 3 is still busy and the host uses tag 4, so replay reports a false divergence.
     - requirement missed
     - Replay matches host, opcode and line address. The tag is kept in the record for the trace only.
     - * replay_timing_seeds, hosts that allocate tags by completion timing, reissued under three timing seeds
   * - DR5
     - A write W to extent E waits behind a backlog when E is released. Reads of the same host to another extent on an idle channel complete first, a completion count reaches its snapshot, the release reports done, E is granted to another host and W lands in its memory. A request that read the map just before the clear was not counted in the snapshot either.
     - data corruption, isolation breach
     - Each host has an epoch bit, taken at the map read and flipped in the cycle of the release map write, and an in-flight counter per epoch. The release completes when the old-epoch counter of every owner is zero, and releases run one at a time.
     - * extent_release_drain, a request to the released extent held back by the host's max-rate bucket while its traffic elsewhere completes, the reference model failing any access under the old mapping after the release completed
       * model case messages_epoch_at_check (MS-3)
       * extent table testbench of dv/unit/control, the drain held by one slow request
   * - DR6
     - After reset the map RAM holds arbitrary contents. A request to an unmapped extent can find a stale valid entry with rights, and an add over a stale valid entry is refused at random.
     - isolation breach
     - Every map is cleared by hardware after reset. Credits and extent commands wait until the clear is done.
     - * reset_clear_random_ram, random RAM contents at start, unmapped accesses return ERR and adds succeed
       * extent table testbench of dv/unit/control, the map clear after reset and after a reset in mid-traffic
   * - DR7
     - Capture in live mode with seq 10 a write to A in flight, seq 11 a read of A held and seq 12 a read of B. Memory sees AW A, AR B, AR A, while replay in commit order gives AW A, AR A, AR B. The log matches the replay but not the captured run.
     - requirement missed
     - While capturing, a channel issues in strict commit order, as in replay (see DR12).
     - * trace_full_random, the captured AXI order against the log
       * replay_timing_seeds, the replayed AXI order against the captured one
   * - DR8
     - Seven aggressors saturate a channel. With 192 IDs free the DRAM controller queues about 150 to 180 commands, and the victim read waits there after winning arbitration at once, which adds about 100 cycles.
     - target missed
     - A per-channel in-flight limit for second-class traffic, set near the unloaded bandwidth-delay product. First-class and log traffic may use the remaining entries, and host reserves are set from the minimum rates.
     - * isolation_p99, with the memory model of the utilization test
       * utilization_uniform
       * inflight_limit
   * - DR9
     - With weights 2,1,1,1,1,1,1,1 the heavy host is owed 0.89 lines per cycle, but 128 outstanding over a 175-cycle round trip caps it at 0.73, and every host misses 3%.
     - target missed
     - The in-flight limit shortens the round trip. The share is defined with per-host ceilings (port rate, and 128 over the round trip), and the excess is shared by weight.
     - * fairness_unequal_weights
       * fairness_no_ceiling, 50,000 cycles each
       * dv/unit/arbiter testbench, the weighted-share phases without noise, with noise and with the log requester
   * - DR10
     - Counting spill beats as memory work makes the logging cost zero by construction, while hosts lose 20% of their throughput to one line of records per four commits.
     - target measure not honest
     - Logging cost is measured on host-served throughput. Full-rate capture is a listed miss with its 20% floor, and a triggered capture of at most a fifth of the commits is reported beside it. The log requester has a tracker reserve for its share of the bandwidth-delay product.
     - * trace_logging_cost, host-served throughput with capture of every commit and with a window-triggered capture that must log at most a fifth of them
   * - DR11
     - A release completes while a request that read the old map entry is still in ingress and not yet counted.
     - data corruption, isolation breach
     - The epoch counters count up in the cycle of the map read and down when the decode check rejects the request.
     - * release_race
       * extent_release_drain
   * - DR12
     - During capture one host repeating a line stalls its channel for every host, because the issue queue is strictly ordered and the repeated request waits at its head.
     - isolation breach (stall)
     - During capture and replay a queue head whose channel line is in flight on its channel is not eligible, so a committed request never waits in the issue queue.
     - * trace_hot_line, the other hosts' p99 read latency and the channel throughput while one host repeats a line
   * - DR13
     - With one minimum bucket per host, a host whose reservation is concentrated on one channel spends its tokens on grants to other channels, so the reserved channel is not protected.
     - target missed
     - Minimum buckets per host and channel, each with its own rate.
     - * isolation_one_channel
       * isolation_p99
       * QoS testbench of dv/unit/control, every host's min bucket on every channel against the bench's model
   * - DR14
     - After a port restart or a reset the host and the pool disagree about the credits each side holds, so the host overruns a queue or the pool waits forever.
     - lost request, hang
     - A per-host active output. When it rises both sides start from zero credits, and the pool and the host advertise theirs afresh.
     - * restart_credits
       * fatal_each_cause, a restart after every cause
       * reset_mid_traffic
   * - DR15
     - A host withholds its response credits. Its tracker entries stay busy and its queued requests never complete at memory, so every release waits forever on its old-epoch counter.
     - hang
     - A response timeout makes the host fatal. Its responses are dropped, its entries are freed and the release drains.
     - * response_timeout
       * response testbench of dv/unit/tracker, the response timeout with no credit given
   * - DR16
     - Read and write credits share the header slots, so admission is not monotone and a valid replay can deadlock.
     - hang
     - The header slots are split into a read share and a write share, and credits of each kind are returned only against their own share.
     - * credit_shares
       * replay_credit_kinds, a replayed stream whose writes wait behind reads of the same host
       * model case messages_shared_slots (MS-1)
   * - DR17
     - While capturing, host 0 queues a write of line X and then a read of X. The write is picked in one cycle, and the eligibility for the next pick was formed before the write was known, so the read is picked at once, links behind the write in the hazard unit and waits about one memory round trip at the head of the strict issue queue, stalling every host on the channel. Two hosts granted one line in consecutive cycles fail the same way. When capture ends with such an entry waiting, younger entries in live order can pass it.
     - isolation breach, requirement missed
     - A line counts as in flight from its pick, so the pick of the previous cycle and the same cycle are covered by registered head-to-head and head-to-next-entry matches and a compare against the registered grant. Entries committed under the rule carry a strict flag, and strict issue ends only after the last strict entry has issued.
     - * trace_write_read_back, no loss of channel throughput
       * trace_same_cycle_pair
       * capture_rule_commit_compare (CR-2)
       * capture_rule_strict_issue, the order of CR-8 at AXI, although its commands wait behind the hazard unit, so the strict hold of a woken entry is not reached there (Test plan, Capture rule tests)
       * model cases capture_no_pick_compare, capture_no_commit_compare, capture_back_to_back and capture_strict_by_mode (CR-1, CR-2, CR-4, CR-8)
       * dv/unit/arbiter testbench, cases case_consecutive_picks, case_same_cycle_heads and case_write_then_read
       * dv/unit/hazard testbench, cases "strict entries in commit order ahead of a later woken entry" and "exit from strict issue"
       * the hazard checker's assertions a_strict_no_predecessor and a_strict_not_linked, in every test
       * order proof (make formal), in live and strict issue
   * - DR18
     - The log requester's reserve resets to 0 while the host reserves may take every tracker entry, so the spill never gets an entry. Lossless capture fills the ring, holds every host on the channel, and through the credit rule every host everywhere, and a stop cannot flush. A host withholding response credits can hold the shared pool with the same result, and an urgent level above the hold level with an in-flight limit of 0 never grants the spill.
     - hang
     - LOG_RESERVE resets to a non-zero value and counts in the sum of reserves, arm and replay start are refused while it is 0, the log requester is first class whenever the lossless hold is on, and the hold applies only while capture runs or flushes.
     - * trace_reserve_withhold, every host reserve at its largest and a host withholding response credits
       * trace_arm_refused
       * trace_ring_lossless
       * dv/unit/tracker testbench, phases "log reserve limit" and "no log reserve"
   * - DR19
     - During replay, host 3 goes fatal before it sends the request that the next record names. No mismatch arises, the other hosts fill their channel shares and their credits stop on every channel until the replay timeout, or for ever with a timeout of 0.
     - hang, isolation breach
     - A named host that is fatal or whose port is not active raises a divergence at once, with a cause of its own. The specification states that a timeout of 0 can hang a replay.
     - * replay_host_fatal
       * dv/unit/replay testbench, cases "fatal host", "inactive host" and "fatal host, head matching"
   * - DR20
     - A replay start is accepted right after a stop, before the flush has ended. Log reads then share the ring with lines not yet spilled and can pass spill writes to the same region line on AXI, so stale records are replayed. A replay start while armed, or an arm during replay, puts both on one ring and one region.
     - lost records, false divergence
     - A replay start needs an idle pool, which includes no capture armed, running or flushing and no log command in flight, and an arm is refused while replay is active.
     - * replay_flush_and_arm, a start before the flush has ended and an arm during replay
       * replay_start_refused
       * dv/unit/trace_control testbench, test_refusals (an arm while replay is active) and test_replay (each start refusal alone)
   * - DR21
     - A host trigger fires on host 0 while the pool is loaded. Host 1's write to Z on a backed-up channel commits after the start and is logged, its earlier read of X on an idle channel committed before the start and is not, and its later read of Y is logged. In replay host 1 cannot skip the read of X, so the first record mismatches, and the memory contents at the start are not defined either.
     - requirement missed
     - The start is a cut in arrival time. Exactly the requests that arrive at or after the cut are logged, and on each channel a post-cut head waits until every pre-cut request for the channel has committed. The start record carries the cut time.
     - * trace_triggered_under_load, the logged set against the cut and the order of pre-cut and post-cut commits
       * replay_triggered_cut, each host reissuing its stream from the cut
       * dv/unit/arbiter testbench, cases case_drain and case_late_precut
   * - DR22
     - The log reserve is lent to hosts outside capture. Host 0 withholds response credits and holds 108 of 192 entries while hosts 1 to 7 run inside their reserves. An arm takes the reserve back from the shared pool, but the start drain waits only for R and B, not for entries to be freed, so the log takes the entries that hosts 1 to 7 free and they fall to about 7 entries each until host 0 times out. On the small build with RSP_TIMEOUT 0 the flush never gets an entry and capture stays flushing until reset.
     - isolation breach, hang
     - The change was dropped. LOG_RESERVE stays in force at all times, and the specification says so where it states what one host may hold.
     - * trace_reserve_withhold
       * single_host_rate, whose ceiling counts the entries that one host may hold
   * - DR23
     - A log read answered with an error is to end a replay with a divergence of its own cause, but the cause field has two bits and codes 0 to 3 are taken, so a code 4 would read as a mismatch with fields taken from the failed beat. A record of a reserved type in a failed beat would also be reported as a gap first.
     - requirement missed
     - The cause is three bits, [5:3] of the divergence record, and cause 4 is a log read error. A marked line presents no record, so it is tested alone, and its divergence record carries only the channel and the region line of the line.
     - * replay_log_slverr, the whole divergence record against the model
       * dv/unit/replay testbench, cases "marked line of padding", "marked line of start records", "marked line of commit records" and "marked first line"
   * - DR24
     - A log read answered DECERR with zero data is marked, but the unpack stage takes a line of padding as empty and pops it as it arrives, so the sequencer never reaches it and presents the record after it, which raises a false mismatch on another host. A failed beat whose data decodes as start records is skipped the same way.
     - requirement missed
     - The mark is tested where a line enters the unpack stage. A marked line never counts as empty, is never popped ahead of the line before it, and loads as one error record, which the sequencer turns into cause 4 without decoding any field of the line. A read answered OKAY with RUSER 1 is a failed beat too.
     - * replay_log_decerr, zero data and data of start records
       * replay_log_poison
       * dv/unit/logger testbench, case "failed log reads: padding, start records, OKAY with poison"
       * dv/unit/replay testbench, case "marked line after empty lines"
   * - DR25
     - Two captures of one set of streams under different timing. The second capture's spill write of line 40 fails, so memory keeps the first capture's line 40. Its read back returns OKAY, the replay grants in the first capture's order and ends done with no divergence. An arm that is stopped before its start would also clear a flag set at the arm and leave the damaged log unmarked.
     - requirement missed
     - Each channel keeps the lowest region line whose spill write failed in the latest capture (TRACE_DAMAGED, TRACE_STATUS.damaged), cleared at the start of a capture and not at the arm. A replay's read of that line is marked whatever its response and diverges with cause 4.
     - * replay_damaged_spill, two captures under two timing seeds and a replay
       * trace_damaged_kept, an arm stopped before its start, a new start and a reset
       * dv/unit/logger testbench, case "failed spill writes, the damaged line replayed, the damage kept over an arm"
       * dv/unit/trace_control testbench, test_damaged
   * - DR26
     - Add A (host 0, index 5) is running when add B (host 1, index 6) is written with its access phase 4 cycles after A's, so B reaches the extent table in the cycle of A's map write. B is refused, but EXT_STATUS shows busy clear, done set and A's OK, with one done pulse, so software waiting on B believes B was added. The same happens when B meets the end of a release's drain.
     - wrong status, lost command
     - When a refusal and the running command's end fall in one cycle, EXT_STATUS shows busy clear, done set and NOT_READY, and one EXTENT_DONE is raised. The running command's map change still takes effect. A command cannot be accepted in another command's last cycle, because acceptance needs the idle state.
     - * dv/unit/control extent table testbench, case refusal_at_end for an add's map write and a release's drain end, and the model's rule under random commands
       * assertion a_refusal_shown of the extent table checker
       * extent_refusal_at_end, the same at the top level through APB on both builds
   * - DR27
     - Set S is full and line V, owned and modified by B, is at the replacement pointer. A's RDS of Y at n takes V's way in F2 but puts V in the victim buffer only at F3, so C's RDS of V at n+1 misses the buffer in F1 and the set in F2, sends no snoop and reads stale memory, and V ends both in S and in the buffer. An eviction of V at n that frees its slot at F3 likewise meets an RDO of V at n+1 that updates the freed slot.
     - data corruption
     - F2 forwards the victim-buffer changes of the ops in F3 and of the op whose write met its RAM read (insert, holder update, free) as it forwards the set word, and settles the buffer hit in F2.
     - * model cases filter_dr27_insert_n1, filter_dr27_insert_n2, filter_dr27_free (FL-3, FL-4, FL-5)
       * dv/unit/filter testbench, cases "DR27 request to the victim line at n+1 and n+2" and "request to an evicted line at n+1 and n+2", each for RDS, RDO and the other opcodes
       * coherent_full_set, the victim line taken by an RDO one and two requests after the miss, on both builds
   * - DR28
     - While capturing, the eviction of X at n+1 (owner A) waits behind n until A's DATA reaches staging. RDO of Y and Z at n+3 and n+5, lines owned by A, take A's two owner slots and are answered, but strict issue keeps them behind n+1, which waits for a slot. The channel stops with every snoop answered.
     - hang
     - Owner slots are given in commit order, and a commit without a free slot waits its turn in commit order.
     - * model case coherence_slots_at_snoop (CO-4)
       * dv/unit/tracker coherent testbench, cases owner_slots and owner_slot_order
       * coherent_co4, three owner transfers from one host, live with a read held at memory and while capturing with the host's response credits held back, on both builds
   * - DR29
     - B owns and has modified X in coherent extent E. A release clears the maps, B's WB of X in the next cycle gets ERR and its data is discarded, the walk evicts X, B answers without data, goes fatal, and X is poisoned.
     - data loss, a compliant host made fatal
     - A coherent release puts the entries into a releasing state in which WB and EVC pass and other opcodes get ERR 1, walks the filters after the first drain, and clears the entries with a second epoch flip and drain once the walk's evictions have completed.
     - * extent_coherent_release and extent_coherent_reset, the releasing state, both drains and the walk step at the top level on both builds
       * dv/unit/control extent table testbench, the coherent release steps with requests in flight at each step
       * coherent_release, a release of lines owned and modified by several hosts with write-backs sent around the command and before the answer to the walk's snoop, on both builds
   * - DR30
     - B's RDO of Y is queued when B's link falls. If it commits before the walk, Y is owned by B and the walk poisons valid memory although B never got the line, and if after, Y stays owned by B, a later RDS poisons it, and a restarted B answers without data and goes fatal again.
     - isolation breach, data loss
     - A commit of a fatal host never makes it a holder, and the fatal host's walk starts after its queued and in-ingress requests have committed or been rejected.
     - * model cases coherence_fatal_made_holder, coherence_fatal_walk_first (CO-8, CO-11), filter_walk_keeps_buffer (FL-11)
       * coherent_fatal_host, a host fatal with a WB, an RDO and an RDS queued, then a restart and a snoop to it, and coherent_co8 and coherent_co11, on both builds
       * coherent_fatal_restart, a snoop queued for the host before its fall never reaching it after its restart, on both builds
   * - DR31
     - Before the cut B owns X. After it, A's RDS of X is logged, and the capture issues B's write-back of X and then the read. The replay starts with X in no filter and issues the read alone, and the records match, so no divergence is raised although the command sequences and A's data differ.
     - requirement missed
     - The capture's start drain and a replay start walk every filter and evict every line, so both runs start from an empty filter, and a replay needs memory as the capture's start walk left it.
     - * model cases filter_capture, filter_capture_two_ways and filter_walk_once (FL-10)
       * coherent_capture_replay, a capture started with owned, modified and shared lines cached, replayed under three timing seeds with each channel's AXI command sequence compared, on both builds
   * - DR32
     - Once a channel's filter is full, every RDS or RDO miss makes a victim. With four eviction entries living about 160 cycles each, evictions run at about 0.025 per cycle, the victim buffer fills and every coherent head waits, other hosts' hits included.
     - budget missed, isolation breach
     - EVICT_RESERVE is a register in the reserve sum, the victim buffer has two slots per host, a slot is reserved at the grant, and a host's RDS and RDO heads wait only on its own slots. The specification gives the miss rate of a full filter.
     - * model cases filter_shared_slots and filter_reserve_at_victim (FL-7, FL-8)
       * coherent_thrash, one host missing into full sets beside hosts reading lines they hold, with the miss rate against the rule of Evictions and the readers' rate and p99 latency against their values alone, on both builds
   * - DR33
     - Host C withholds response credits, so its staging FIFO is full. Its stale EVCs of X1 and X2 cannot move their CMPs to staging, so on coherent lines they never wake A's RDO of X1 and D's RDO of X2, which hold both owner slots of host B, and every later commit that snoops B waits until C's response timeout. Under capture the woken successor also waits at the head of strict issue.
     - isolation breach, hang with RSP_TIMEOUT 0
     - A coherent successor is woken as on any other line, when the predecessor's response joins its host's ready list, and snoops keep their order with the responses of each (channel, host) pair from that point on.
     - * model cases coherence_fatal and coherence_fatal_strict, in which a response joins its host's order as soon as it is ready
       * coherent_co2 and coherent_co3, a snoop made ready behind a DATA held outside and inside the staging FIFO, on both builds
   * - DR34
     - A's RDO of X is answered ERR 4, yet A is the owner. C's RDS of X snoops A, which answers with arbitrary data and no poison, and C's DATA returns it unpoisoned.
     - data corruption
     - An owner whose RDS or RDO was answered ERR 4 or 5 answers with poison set, and its WB carries poison, until it has written every byte of the line.
     - * coherent_uncached, an RDO answered with SLVERR whose owner answers a later read with poison, on both builds
   * - DR35
     - Host B owns most lines of a full filter and answers every snoop just inside SNOOP_TIMEOUT. Evictions of its lines keep every EVICT_RESERVE entry for tens of thousands of cycles, so host A's victims, of lines B never held, wait for an entry and hold A's slots and heads.
     - isolation breach
     - A victim keeps its slot until its eviction completes, and EVICT_RESERVE resets to the number of victim slots of a channel where TRACKERS allows, so every victim finds an entry.
     - * coherent_registers, the reset value of EVICT_RESERVE on each build and the entries that one host reaches
       * dv/unit/tracker coherent testbench, case evict_reserve
   * - DR36
     - A's slot 0 holds a victim and slot 1 is free. A's RDS of Y1 is picked at t and reserves slot 1. At t+1 the slot test still sees the state of t and picks A's RDS of Y2. Both miss, and two victims meet one slot.
     - data corruption
     - The slot is judged at the pick, counting the reservations of every earlier pick.
     - * model case filter_reserve_at_victim, with the reservation at the grant
       * dv/unit/filter testbench, case "a slot is reserved by every earlier grant and kept until the eviction completes", and dv/unit/arbiter testbench, case slot_hold
   * - DR37
     - A triggered capture on the large build with no coherent extent mapped walks 1,024 sets on every channel at its start, which adds about 5% to the logging cost of the triggered capture.
     - requirement missed
     - Each channel counts the lines of its filter and victim buffer, and a walk on a channel whose count is zero ends at once.
     - * dv/unit/filter testbench, cover point "walk on an empty filter" and the capture and replay start walks of case "pointer of a set emptied by EVCs", each ending without a step
       * trace_logging_cost, the triggered capture's cost with no coherent extent mapped, on both builds
   * - DR38
     - A coherent release during replay reaches its walk, whose victims can never be committed under the replay gate, so the walk fills a host's slots and that host's next record times out, or the replay hangs with REPLAY_TIMEOUT 0.
     - hang, false divergence
     - The walk of a coherent release waits until the replay has ended.
     - * dv/unit/filter testbench, case "release walk held while replay is active"
       * not reached at the top level, where no run releases a coherent extent while replay is active
   * - DR39
     - Eight hosts of weights 8,4,2,2,1,1,1,1 send to random lines over four channels with a memory latency of 20. A host's credits stop while its fullest channel queue holds about 11 reads, so its other queues run empty at times. On such a channel it loses its turns, and a share kept per channel lets the others take them, so hosts of weight 1 end up to 5% short and hosts of weight 2 above their share.
     - requirement missed
     - The share account of the hosts is kept for the whole pool, so a host that missed grants on one channel is owed on every channel and makes them up where it has heads. Owed requesters that are satisfied are served before the other owed ones, so that a host held by its own tags waits no longer than it must.
     - * fairness_low_latency, fairness_short_latency_mixed and fairness_long_latency_reads, which miss 3% on the large build with the account kept per channel
       * the other fairness runs, on both builds
       * dv/unit/control QoS testbench, the account against a model of its rules, and dv/unit/arbiter testbench, satisfied owed candidates first
       * wait proof (make formal), every second-class grant to others bounded with the owed flags left free
   * - DR40
     - With the reset values the host reserves hold half of the tracker entries and leave 47 shared on a channel of the large build. With weights 8,4,2,2,1,1,1,1 and a memory latency of 100, the hosts of weights 8 and 4 need about 29 entries each, are refused entries whenever the shared pool runs out, and the hosts of weight 1, inside their reserves, take the grants, up to 8% above their share.
     - requirement missed
     - The reset reserve is 1, so that no entry is held back at reset for a host that does not use it (see DR41).
     - * fairness_unequal_weights and fairness_read_only on the large build
       * trace_hot_line on the small build
       * reset values in the registers testbench and in check_reset_values of every top-level run
   * - DR41
     - Eight hosts of weights 8,8,8,1,1,1,1,1 send to random lines with a memory latency of 150 and every register but WEIGHT at its reset value. Reset reserves of 10 hold 80 entries of a channel of the large build and leave 63 shared, while the hosts of weight 8, held by their 128 tags, need about 94 entries per channel. They are refused entries whenever the shared pool runs out, and the hosts of weight 1 take the grants from their reserves. INFLIGHT_LIMIT at 112 also caps a channel at about 0.7 lines per cycle, so the heads of the weight-8 hosts wait for room and their round trips grow. The hosts of weight 1 are served up to 33% above their share.
     - requirement missed
     - The reset reserve is 1 and the reset value of INFLIGHT_LIMIT is TRACKERS. Four hosts of weight 8 at a latency of 150 still need more entries than the 143 that LOG_RESERVE and EVICT_RESERVE leave to the hosts, which is listed as a known failure.
     - * fairness_heavy_hosts_long and fairness_heavy_hosts_long_reads on both builds
       * fairness_four_heavy_long_reads on the large build, a known failure
       * reset values in the registers testbench and in check_reset_values of every top-level run
   * - DR42
     - The same hosts with a memory latency of 100. Alone, a host of weight 8 has a round trip of 120 cycles, so its ceiling is its port rate. The move stage of a channel moves one response per cycle and runs nearly full while the channels are saturated, so every response waits there about 6 cycles, oldest first. The round trip of the weight-8 hosts grows to about 129 cycles, their 128 tags then hold them to 0.988 lines per cycle, and the hosts of weight 1 take the rest, 4% above their share.
     - requirement missed
     - Hosts with at least 112 requests outstanding are picked first in the move stage, with a pause after 8 such picks in a row while another host waits, so that the wait of the other hosts stays bounded. Their rates are set by the arbiter and do not depend on that wait.
     - * fairness_heavy_hosts and fairness_heavy_hosts_reads on both builds
       * dv/unit/tracker ready testbench, the move order with flags at random and with one host held short of tags
       * the ready unit's checker, the first group and the pause bound
