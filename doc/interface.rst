=====================================
Edgerton-PMC interface specification
=====================================

Edgerton-PMC is a pooled-memory controller. Up to eight hosts reach a shared DRAM pool through their own ports, and the pool serves them through up to four AXI4 memory channels with 512-bit data. Each host translates its addresses through its own extent map, which gives it 1 GB extents of the pool with read and write rights. Requests wait in per-host, per-channel queues in front of one arbiter per channel, where weighted shares, minimum and maximum rates and tracker reservations apply. Accesses to one line reach memory in commit order. A host that breaks the port protocol is isolated from the others and can be restarted alone. Configuration, extent commands, status and counters are reached over APB4.

The block has one clock (``clk``, 360 MHz target) and one asynchronous active-low reset (``rst_n``), which is synchronized inside the block. Times are given in cycles of ``clk``. Register offsets, fields and codes are also given in the C header ``include/edg_regs.h``.

Builds
======

The builds are parameter sets of the top level ``edg_top``, whose parameter defaults are those of the large build.

============  =====  =====  ======  =====================================
Parameter     Large  Small  Formal  Meaning
============  =====  =====  ======  =====================================
NUM_HOSTS     8      2      2       host ports
NUM_CHANNELS  4      1      2       AXI4 memory channels
TRACKERS      192    64     4       tracker entries (AXI IDs) per channel
LOG_RECORDS   8192   2048   512     trace records per channel ring
============  =====  =====  ======  =====================================

The following sizes are the same in every build.

=============================================  ==========================================
Item                                           Value
=============================================  ==========================================
Header slots per host and channel              32 (read share 16, write share 16, one FIFO)
Write-data slots per host and channel          16
Response staging entries per channel and host  4
Requests outstanding per host                  128
Tags per host                                  256 (8-bit tag)
Response credits held by the pool per host     128
Extent map entries per host                    4096
Time base                                      48 bits
Commit sequence number                         24 bits
=============================================  ==========================================

The write-data slots equal the write share, so every write credit is backed by a slot in each channel. The shares are 16 rather than 8 because a host that spreads random addresses over four channels keeps only a few requests queued per channel under the credit rule, and with shares of 8 its channel queues often ran empty, so it lost deficit round-robin turns and missed its weighted share by up to 4%. A staging credit takes four cycles to return, so each (channel, host) pair has four staging entries, which lets it move one response per cycle. Two entries would cap a pair at half a response per cycle.

The formal build exists for proofs. The channel selection width is k = log2(NUM_CHANNELS), so k is 2 in the large build, 0 in the small build and 1 in the formal build.

Ports
=====

Every host port signal is a vector over the hosts (index h), and every memory signal a vector over the channels (index c). The tables give the width of one element.

Clock, reset and interrupt
--------------------------

==========  ===  =====  ==============================
Port        Dir  Width  Description
==========  ===  =====  ==============================
clk         in   1      clock
rst_n       in   1      asynchronous reset, active low
pool_irq_o  out  1      interrupt, active high, level
==========  ===  =====  ==============================

Host ports
----------

==========================  ===  =====  =========================================
Port                        Dir  Width  Description
==========================  ===  =====  =========================================
host_pool_req_valid_i       in   1      request message present
host_pool_req_opcode_i      in   3      request opcode
host_pool_req_tag_i         in   8      request tag
host_pool_req_line_i        in   36     host line address (64-byte lines)
host_pool_req_mask_i        in   64     byte mask, WRM only, bit i enables byte i
host_pool_req_data_i        in   512    write data, byte i in bits [8i+7:8i]
host_pool_req_poison_i      in   1      write poison
pool_host_read_credit_o     out  1      one read credit (RD)
pool_host_write_credit_o    out  1      one write credit (WR or WRM)
pool_host_rsp_valid_o       out  1      response message present
pool_host_rsp_opcode_o      out  2      response opcode
pool_host_rsp_tag_o         out  8      tag of the request answered
pool_host_rsp_data_o        out  512    read data, DATA only
pool_host_rsp_poison_o      out  1      read data is poisoned, DATA only
pool_host_rsp_error_o       out  3      error code, ERR only
pool_host_rsp_load_class_o  out  2      load class of the host
host_pool_rsp_credit_i      in   1      one response credit from the host
host_pool_link_up_i         in   1      the host link is up
pool_host_active_o          out  1      the port is active, see Port activation
==========================  ===  =====  =========================================

Memory channels
---------------

Each channel is an AXI4 master. AXI4 signals not listed (AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION) are not present, and the slave must take their default values.

==================  ===  =====  =================================
Port                Dir  Width  Description
==================  ===  =====  =================================
pool_mem_awvalid_o  out  1      write address valid
mem_pool_awready_i  in   1      write address ready
pool_mem_awid_o     out  8      tracker entry
pool_mem_awaddr_o   out  42     channel line x 64
pool_mem_awlen_o    out  8      always 0
pool_mem_awsize_o   out  3      always 6 (64 bytes)
pool_mem_awburst_o  out  2      always INCR (1)
pool_mem_wvalid_o   out  1      write data valid
mem_pool_wready_i   in   1      write data ready
pool_mem_wdata_o    out  512    write data
pool_mem_wstrb_o    out  64     all ones for WR, the mask for WRM
pool_mem_wlast_o    out  1      always 1
pool_mem_wuser_o    out  1      write poison
mem_pool_bvalid_i   in   1      write response valid
pool_mem_bready_o   out  1      high once out of reset, see Reset
mem_pool_bid_i      in   8      write response ID
mem_pool_bresp_i    in   2      write response
pool_mem_arvalid_o  out  1      read address valid
mem_pool_arready_i  in   1      read address ready
pool_mem_arid_o     out  8      tracker entry
pool_mem_araddr_o   out  42     channel line x 64
pool_mem_arlen_o    out  8      always 0
pool_mem_arsize_o   out  3      always 6
pool_mem_arburst_o  out  2      always INCR (1)
mem_pool_rvalid_i   in   1      read data valid
pool_mem_rready_o   out  1      high once out of reset, see Reset
mem_pool_rid_i      in   8      read data ID
mem_pool_rdata_i    in   512    read data
mem_pool_rresp_i    in   2      read response
mem_pool_rlast_i    in   1      ignored, every read is one beat
mem_pool_ruser_i    in   1      read data is poisoned
==================  ===  =====  =================================

APB
---

=============  ===  =====  ======================================
Port           Dir  Width  Description
=============  ===  =====  ======================================
apb_psel_i     in   1      select
apb_penable_i  in   1      access phase
apb_pwrite_i   in   1      write
apb_paddr_i    in   16     byte address, bits [1:0] must be zero
apb_pwdata_i   in   32     write data
apb_pstrb_i    in   4      byte strobes, see Registers
apb_pprot_i    in   3      ignored
apb_prdata_o   out  32     read data
apb_pready_o   out  1      high in the access phase, see Reset
apb_pslverr_o  out  1      access to an unmapped address
=============  ===  =====  ======================================

Host port protocol
==================

A host port carries at most one request message per cycle toward the pool and at most one response message per cycle toward the host. Request credits flow from the pool to the host and response credits from the host to the pool, each as single-cycle pulses worth one credit.

Requests
--------

A request is present when ``host_pool_req_valid_i`` is high. Fields other than valid are ignored while valid is low, and fields that the opcode does not use are ignored.

======  ====  ======  =============================  ========================================  ============
Opcode  Code  Credit  Fields used                    Memory access                             Response
======  ====  ======  =============================  ========================================  ============
RD      0     read    tag, line                      one AXI read                              DATA, or ERR
WR      1     write   tag, line, data, poison        one AXI write, every byte                 CMP, or ERR
WRM     2     write   tag, line, mask, data, poison  one AXI write, bytes enabled by the mask  CMP, or ERR
======  ====  ======  =============================  ========================================  ============

Codes 3 to 7 are unknown opcodes, which make the host fatal. A write with poison set stores the line poisoned (WUSER is 1). A WRM with an all-zero mask is a valid request, reaches memory with WSTRB zero and is answered with CMP.

Responses
---------

======  ====  =============================  ======================================
Opcode  Code  Fields used                    Meaning
======  ====  =============================  ======================================
DATA    0     tag, data, poison, load class  read data, poison set when RUSER was 1
CMP     1     tag, load class                the write has completed at memory
ERR     2     tag, error, load class         the request failed with the error code
======  ====  =============================  ======================================

============  ====  ================================================================  ===============
Error         Code  Cause                                                             Memory accessed
============  ====  ================================================================  ===============
ERR_UNMAPPED  1     the map entry at the extent index is not valid                    no
ERR_NO_RIGHT  2     the entry lacks the read right (RD) or the write right (WR, WRM)  no
ERR_TRACE     3     the pool extent is inside the trace region                        no
ERR_SLVERR    4     the memory answered SLVERR on R or B                              yes
ERR_DECERR    5     the memory answered DECERR on R or B                              yes
============  ====  ================================================================  ===============

Fields that the opcode does not use carry no meaning and must be ignored by the host. Every response carries the load class of its host, described under Quality of service. Responses to one host come in any order, whatever their channels and opcodes.

Credits
-------

A request spends one credit of its kind: RD a read credit, WR and WRM a write credit. The pool returns at most one read credit and one write credit per cycle. The numbers below are kept by the pool per host.

* held read and held write: credits returned to the host and not yet spent.
* in ingress: requests of that kind captured and not yet enqueued or rejected by the decode check (the lookup skid and stages I1 to I4).
* queued reads on channel c: read headers in the host's queue for channel c.
* slots in use on channel c: write-data slots of the host on channel c, taken at enqueue and freed when the tracker reads the data for its W beat.

A read credit is returned in a cycle only while both hold:

* held read + reads in ingress + max over c of queued reads on c < 16
* held read < read allowance

A write credit is returned in a cycle only while both hold:

* held write + writes in ingress + max over c of slots in use on c < 16
* held write < write allowance

The allowances are the fields of the host CREDITS register (1 to 16 each, reset 16). The rule is evaluated in the cycle before the pulse. In that evaluation a credit counts as held from the cycle of its pulse through the cycle of the request that spends it, which counts as in ingress from the next cycle. A request in the same cycle as its credit pulse may already spend it. The rule reserves a header slot or a data slot in every channel queue for each credit held and each request in ingress, so a credited request always finds room in its own channel whatever its address. Reads and writes have separate shares of 16 headers each in the one header FIFO, and credits of each kind are returned only against their own share. Admission of one kind therefore never depends on traffic of the other, which replay relies on.

Response credits arrive as pulses on ``host_pool_rsp_credit_i``, and a credit pulsed in cycle t may be spent from cycle t+1. A response is sent only while the pool holds a response credit, and spends one. The pool holds at most 128. A pulse in a cycle that starts with 128 credits held is a response credit overflow, even if a response leaves in that cycle, and makes the host fatal.

Tags and outstanding requests
-----------------------------

A tag is busy from the cycle after its request is at the port up to the cycle before its response leaves the port, so a request in the same cycle as that response may already reuse it. A request with a busy tag makes the host fatal. The outstanding count is the number of busy tags, with the same timing. It is at most 128, and a request that would make it 129 makes the host fatal. A discarded message (see Fatal conditions) takes no tag.

Port activation
---------------

``pool_host_active_o`` is high only while all of these hold: the block is out of reset, the extent map clear has finished, the link-up input is high and the port is not fatal. It is a registered output, so it follows these conditions one cycle late.

When active rises, both sides start from zero. The pool holds no response credit and the host holds no request credit. The pool then returns request credits under the credit rule, the first no earlier than the cycle in which active is first high, and the host must advertise its response credits afresh. The host must not send a request before it holds a credit of that kind.

While active is low, the pool ignores request messages and response credit pulses, which therefore never make the host fatal, returns no credits and sends no responses. When active falls the host must drop every credit it holds and every outstanding tag.

Address decode
==============

The host line address (36 bits) is split into an extent index (bits [35:24]) and an offset (bits [23:0]). The index selects one entry of the host map, which holds a valid bit, a read right, a write right and a 12-bit pool extent. The map is read once per request, with the lookup issued at I1.

The checks are made in this order, and the first that fails decides the error:

#. The entry is not valid: ERR 1.
#. RD without the read right, or WR or WRM without the write right: ERR 2.
#. TRACE_BASE is not zero and the pool extent is at least TRACE_BASE: ERR 3.

A request that fails never reaches memory. Its ERR is queued in the host error queue (128 entries, which never fills) and its share slot is freed at once.

A request that passes is placed in the queue of its channel. With p the pool line and k the channel selection width:

* pool line p = {pool extent, offset}, 36 bits
* channel c = p[k-1:0] xor p[12+k-1:12] xor p[24+k-1:24] (0 when k is 0)
* channel line = p >> k
* AXI address = channel line << 6 (the top k bits of the 42-bit address are zero)

The mapping from the pool line to channel and channel line is one to one. For example, in the large build, host line 0x001000005 with entry 1 mapped to pool extent 0x003 gives pool line 0x003000005, channel 2 (01 xor 00 xor 11), channel line 0x000C00001 and AXI address 0x000_3000_0040.

Extents
=======

Software changes the maps with extent commands. EXT_OWNERS holds the owner set (bit h for host h, bits at or above NUM_HOSTS ignored) and EXT_ENTRY the host extent index, the pool extent and the rights. A write to EXT_CMD starts a command with the values these registers hold at that write. Commands run one at a time.

=======  ====  ====================================  ===================================================================================================
Command  Code  Refused with status                   Effect
=======  ====  ====================================  ===================================================================================================
add      1     NOT_READY, NO_OWNER, BUSY_MAP, TRACE  writes the entry {valid, read, write, pool extent} at the index of every owner in one cycle
release  2     NOT_READY, NO_OWNER, NOT_VALID        clears the entry at the index of every owner and flips the owners' epochs in one cycle, then drains
=======  ====  ====================================  ===================================================================================================

=========  ====  ======================================================================
Status     Code  Condition
=========  ====  ======================================================================
OK         0     the command completed
BUSY_MAP   1     add, some owner already holds a valid entry at the index
TRACE      2     add, TRACE_BASE is not zero and the pool extent is at least TRACE_BASE
NOT_VALID  3     release, some owner holds no valid entry at the index
NO_OWNER   4     the owner set is empty
NOT_READY  5     a command is busy or the map clear has not finished
=========  ====  ======================================================================

When several refusals apply, the first in the order NOT_READY, NO_OWNER, BUSY_MAP or NOT_VALID, TRACE is reported. TRACE is judged against the active TRACE_BASE in the cycle after the EXT_CMD write. A refused command changes no map. Rights and pool extent are not checked by a release, and an add does not check whether the pool extent is mapped elsewhere, so software may share a pool extent between hosts or map it at two indices of one host.

EXT_STATUS.busy is set by the command write. For an add it stays set until the map write, and for a release until the drain completes. When the command ends, busy clears, done is set, EXT_STATUS.code shows the outcome and IRQ EXTENT_DONE is raised. A refused command ends the same way without a map write, and raises EXTENT_DONE too. A command written while another is busy is refused with NOT_READY without disturbing the running command. EXT_STATUS then shows busy and done set together with NOT_READY, and IRQ EXTENT_DONE is raised. The running command later reports its own outcome. When the running command ends in the cycle in which the refusal is taken, the cycle after the EXT_CMD write, EXT_STATUS instead shows busy clear, done set and NOT_READY, and EXTENT_DONE is raised once. The running command's map change still takes effect, but its outcome is not shown, because software waits on the later command. A command write clears done until that command ends or is refused.

The map write is made no earlier than the fifth cycle after the access phase of the EXT_CMD write, and done is set in the cycle after the write for an add. A release tests its drain from the second cycle after its write.

A map write waits until the lookup skid of every owner is empty. While a write is pending, an owner whose skid is occupied returns no request credits, so the wait is at most the owner's credit count in cycles.

Release drain
-------------

Each host has a one-bit epoch and two in-flight counters, one per epoch value. A request is counted up in the epoch current in the cycle of its map lookup (I1), and counted down when it is rejected by the decode check or when it completes at memory (its R or B handshake). The release flips the epoch of every owner in the cycle of its map write, so a request that read the old entry is counted in the old epoch. The release completes when the old-epoch counter of every owner is zero. After completion no memory access under the old mapping is made.

Note that the old-epoch counter holds every earlier request of the owner, to any extent, so a release waits for all traffic of its owners that read the map before the release. A host that withholds response credits cannot hold a release for longer than the response timeout, because its responses are then dropped and its tracker entries freed (see Fatal conditions).

Commands racing requests
------------------------

A request sees the map as it was before the command's map write when it is at the port no later than the third cycle after the access phase of the EXT_CMD write. A request sees the map as the command left it when it is at the port in or after the setup phase of an EXT_STATUS read, made after the EXT_CMD write, that returns busy clear and done set. A request at the port in between may see either. A verifier must accept either outcome in that window, and no other.

Ordering
========

The commit point of a request is its grant by the arbiter of its channel. The table lists where requests can meet and what is guaranteed there.

=====================================================  =====================================================================================================================================================================================================
Where requests meet                                    Outcome
=====================================================  =====================================================================================================================================================================================================
one host, two requests to one line                     commit and reach memory in arrival order (one FIFO per host and channel)
one host, a read then a write to one line              the read returns the data before the write, the write then applies
one host, a write then a read to one line              the read returns the write's data
two hosts, one line, same cycle                        the channel grants them in some order, which is free, and memory sees exactly that order
read after another host's write to one line            the read returns the write's data if the write committed first, which is certain when the read is sent after the write's CMP was received, otherwise either value is allowed and memory order decides
masked writes to one line                              each applies its mask in commit order, bytes outside a mask keep their previous value
any commands to one line on AXI                        presented on AR or AW in commit order, each only after every earlier-committed command to that line has completed (R or B handshake), reads behind reads included
different lines                                        free order at memory
responses to one host                                  free order
a tracker entry (AXI ID)                               reused only after its previous command completed and its response moved to staging, so no two outstanding AXI commands of a channel share an ID
a tag                                                  busy up to the cycle before its response leaves, a request with a busy tag is fatal
a request and an extent command                        see Commands racing requests
a request and a configuration commit                   see Registers, requests already captured are not affected
a response credit pulse and a response in one cycle    both count, and the overflow check uses the count held at the start of the cycle
an APB clear and a hardware event on one register bit  the event wins: an IRQ_STATUS bit set and cleared in one cycle stays set, an error logged in the cycle ERR_LOG is written stays logged
=====================================================  =====================================================================================================================================================================================================

At the formal build's sizes the rows on commands to one line on AXI, on tracker entries and on tags are proved for every input sequence, together with the answer of every accepted request exactly once with its own tag.

No data is forwarded between requests. A read after a write to the same line waits for the write's B. Each read returns the latest write committed to its line before it, and memory poison follows the same order.

Poison is kept per line by the memory, and the testbench memory model keeps it as follows. A write beat with every strobe set sets the line's poison to WUSER. A beat with some strobe clear sets the poison when WUSER is 1 and otherwise leaves it unchanged, because a partial write cannot repair the bytes it does not write. A WR therefore sets the poison to its poison bit, and so does a WRM with an all-ones mask. A read of a poisoned line returns DATA with poison set.

Memory side
===========

Every command is a single 64-byte beat with the tracker entry as ID: length 0, size 6, burst INCR, address channel line << 6. WSTRB is all ones for WR and the host mask for WRM, WLAST is 1 and WUSER is the poison bit. Each channel has one command stream, so the AR and AW handshakes of a channel occur in issue order, at most one per cycle. W beats follow AW order, and a write's W is never presented before the cycle of its AW. RREADY and BREADY are high from the second cycle out of reset.

An R or B completes its entry at memory. RRESP or BRESP SLVERR gives ERR 4 and DECERR gives ERR 5, for reads and writes alike, and both raise IRQ MEM_ERROR. EXOKAY is taken as OKAY. An R with RUSER 1 and an OKAY response gives DATA with poison set. RLAST is ignored. An R or B whose ID has no outstanding command is a protocol violation by the slave, and the behaviour is then undefined.

Issue order depends on the mode:

* Live mode. A command whose line has no earlier uncompleted command issues in commit order. A command that waited on its line is woken in the second cycle after its predecessor's R or B handshake and is offered for issue the cycle after that, ahead of new commands, except that a ready new command takes its turn after four woken commands in a row. Commands to different lines may therefore pass each other.
* Capture and replay. Commands issue strictly in commit order, and a queue head whose channel line is in flight on its channel is not eligible, so a committed command never waits on its line in the issue queue and a host repeating one line delays only its own requests. See Trace capture and replay for when these rules hold.

Quality of service
==================

Rate buckets
------------

Rates are unsigned 4.16 fixed point in lines per cycle (0x10000 is one line per cycle), so a bucket adds its rate every cycle and needs no divide. Depths are in lines. Levels are signed, because grants are debited after they are made.

Each host has a max bucket. Each cycle its level becomes min(level + MAX_RATE, MAX_DEPTH lines) minus one line per grant being debited that cycle, but not less than -65536 lines. Grants of the host on every channel are debited. The host is max-ok while its level is at least one line.

Each host has one min bucket per channel c. Its level becomes min(level + MIN_RATE[c], MIN_DEPTH lines) minus one line per grant of the host on channel c being debited, second-class grants included, but not less than -4 lines. The host is min-ok on channel c while MIN_RATE[c] is not zero and the level is at least one line. Buckets per channel keep a reservation concentrated on one channel protected. Software keeps the sum of the min rates on each channel below one line per cycle. The floor of a min bucket covers the picks made before a debit is seen (see below), also where a COMMIT lowers MIN_DEPTH meanwhile, so first-class overdraw is repaid, while second-class service beyond the minimum is not carried as a debt that would keep the host second class later. With MIN_DEPTH at least 1, a host whose last pick on channel c was in cycle t is min-ok there for every pick from cycle t + 4 + ceil(5 x 0x10000 / MIN_RATE[c]) on. The floor of a max bucket is never reached, because max-ok stops the host's grants within the pick pipeline, and it only keeps the level in range.

Every bucket is loaded with its depth in the first cycle out of reset, so buckets start full. A depth of 0 keeps the flag low. A grant picked in cycle t is subtracted from the levels at the end of cycle t+2, and picks before cycle t+4 do not see it. A max-ok flag backed by one line can therefore let through four picks on every channel, and a host can be first class on a channel for up to three grants beyond its min bucket. Over any window of W cycles a host is granted at most MAX_DEPTH + MAX_RATE x W / 0x10000 + 4 x NUM_CHANNELS - 1 lines.

Arbitration
-----------

Each channel grants at most one request per cycle. The pick in cycle t uses flags registered at the end of cycle t-1, except for the tracker entry, which is judged in cycle t. A host is a candidate on channel c in cycle t when all of these hold:

* its queue for c had a head in cycle t-1, and that head was not popped in t-1 or had a second entry behind it
* it was max-ok in cycle t-1
* the channel issue backlog was short in cycle t-1 (internal, no register)
* it was min-ok on c in cycle t-1, or the second-class in-flight count on c after the pick and completions of cycle t-1 was below INFLIGHT_LIMIT
* it may take a tracker entry on c in cycle t (see Trackers)

A candidate that was min-ok on c is first class there, and the others are second class. First-class candidates are served round robin by index, starting one past the last first-class grant, ahead of every second-class candidate. First-class grants do not touch the deficit state below, so a host receives its minimum rate and a weighted share of what remains. Queue heads are prefetched, so one host can be granted in consecutive cycles.

Second-class candidates are served by deficit round robin. The requesters are the hosts by index, followed by the log requester (requester NUM_HOSTS). Each requester r has a deficit D[r] and a weight W[r] (WEIGHT, or LOG_WEIGHT for the log requester, read in the cycle of the pick), and the channel keeps a turn pointer P and a turn flag, which reset to requester 0 and no turn. In a cycle without a first-class grant the channel proceeds as follows:

#. If some second-class candidate has a non-zero weight, the grant goes to the first such candidate g at or after P in cyclic index order.
#. If a turn is running, g is P and D[g] is not zero, the turn goes on and D[g] falls by one. Otherwise g starts a turn and D[g] becomes min(D[g] + W[g], 2 x W[g] - 1) - 1.
#. If D[g] is now zero, the turn ends and P moves to g + 1. Otherwise P is set to g and the turn is running.
#. If no second-class candidate has a non-zero weight, the candidates with weight 0 are served round robin, one grant each, starting one past the last such grant.

A turn whose holder is not a candidate when another requester is granted ends there, and the holder keeps its deficit. A requester's deficit is cleared in every cycle in which it has no head (the log requester, no request), and a turn that it holds then ends with P moved to the next requester, so that first-class grants in between cannot let it start a fresh turn in place again and again. The cap of two quanta keeps a requester that is cut short again and again from banking a long burst.

While a second-class requester h with a non-zero weight is a candidate in every cycle and no weight changes, the channel makes at most the sum over the other requesters r with a non-zero weight of (2 x W[r] - 1) second-class grants to others before it grants h. First-class grants come in addition, bounded by the min rates. A first-class candidate in every cycle is granted after at most NUM_HOSTS first-class grants to others.

The in-flight count of channel c holds its second-class grants from the pick until the second cycle after their R or B handshake. A second-class log requester is counted like a host. A second-class grant is made only while the count after the previous cycle was below INFLIGHT_LIMIT, so the count never exceeds the limit, except after a COMMIT that lowers it. An INFLIGHT_LIMIT of 0 stops second-class traffic. The limit keeps second-class backlog out of the memory controller, where no priority applies, and is set near the unloaded bandwidth-delay product of a channel.

Trackers
--------

Each channel has TRACKERS entries. Every host has a reserve and a cap (TRACKER register, the same for every channel). With used[h] the entries of host h in use on the channel, shared = TRACKERS minus the sum of the host reserves and LOG_RESERVE (zero if negative), and borrowed = the sum over hosts of max(0, used[h] minus reserve[h]):

* the host may take an entry only when used[h] < reserve[h], or when used[h] < cap[h] and borrowed < shared.

The reserve test is exact. The shared test sees allocations up to three cycles late and counts those as borrowed, so a host can be refused for a few cycles while borrowed < shared, but borrowed never exceeds shared. An entry is taken at the pick and freed when its response moves to a staging queue, for a fatal host as well. An entry of the log requester is freed in the second cycle after its R or B handshake, when its read data or its write completion passes to the trace logger, and its allocations never count as borrowed. The reset reserve is TRACKERS / (2 x NUM_HOSTS) and the reset cap is TRACKERS. Software keeps the sum of the host reserves and LOG_RESERVE within TRACKERS. LOG_RESERVE is held back from the shared pool at all times, also while no capture or replay is in use, because the start drain of a capture does not free entries held by a host that withholds response credits. One host can therefore hold at most TRACKERS less the other hosts' reserves and LOG_RESERVE, or its cap if that is lower.

Weighted share
--------------

With every host saturating, a host's share of the pool bandwidth is its weight's fraction, except that no host receives more than its ceiling, and the bandwidth a host cannot take is shared by weight among the others. The ceiling of host h is the smaller of one line per cycle (its port rate) and 128 divided by its mean round trip in cycles (request at the port to response at the port, measured over the same window). Formally, shares s[h] = min(ceiling[h], WEIGHT[h] x L), with L chosen so that the shares add up to the bandwidth the pool serves in the window. With random addresses every channel sees the same shares. The fairness target holds each host within 3% of s[h] over 50,000 cycles.

Load class
----------

Every response carries the load class of its host, evaluated from state at most three cycles older than the response at the port. The class resets to between (1).

==============  ====  =======================================================================================================
Class           Code  Condition, first match wins
==============  ====  =======================================================================================================
back-pressured  3     a request credit is withheld because a share or slot count is full while the allowance is not reached
capped          2     the max bucket is below one line
below minimum   0     some MIN_RATE of the host is not zero and every min bucket with a non-zero rate holds at least one line
between         1     otherwise
==============  ====  =======================================================================================================

Fatal conditions
================

========================  ====  ============================================================================================================================================================
Cause                     Code  Condition
========================  ====  ============================================================================================================================================================
credit overflow           1     a request of a kind of which the host holds no credit
unknown opcode            2     opcode 3 to 7
busy tag                  3     a request whose tag is busy
outstanding               4     a request while 128 are outstanding
response credit overflow  5     see Credits
link down                 6     host_pool_link_up_i falls while the port is not fatal
response timeout          7     a response of the host has waited for RSP_TIMEOUT consecutive cycles while the port was active and the pool held no response credit (RSP_TIMEOUT 0 disables)
========================  ====  ============================================================================================================================================================

When a message meets several conditions, the cause recorded is the first in the order unknown opcode, credit overflow, busy tag, outstanding. When a message cause and one of causes 5 to 7 arise together, either may be recorded. Link down counts from any falling edge of link up outside reset, during the map clear included.

The offending message is discarded and never answered. For causes 1 to 4 the fatal cycle is the cycle in which the offending message is at the port. For causes 5 to 7 it is the cycle of the credit pulse, of the falling link-up or of the last waiting cycle, and a request at the port in that cycle may be processed or discarded. Every request at the port before the fatal cycle is processed, and every request after it is discarded.

After the fatal cycle:

* pool_host_active_o falls no later than the second cycle after the fatal cycle, and credit pulses and responses appear only while it is still high
* every response of the host that has not left the port when active falls, ERR from the error queue included, is dropped without spending a response credit, and its tag is released internally, so the outstanding count falls to zero
* the host STATUS shows fatal and the cause, the host's bit in STATUS.fatal_hosts is set and IRQ HOST_FATAL is raised.

Requests processed before the fatal cycle go through decode and, if mapped, commit and complete at memory in order with every other request to their lines, so shared data stays consistent. Only the responses that left the port while active was still high are answered. Other hosts are unaffected. A later cause while the port is fatal changes nothing.

Restart
-------

A write of 1 to bit 0 of the host CTRL register restarts the port. It is taken only while the host is fatal, its outstanding count is zero and its link-up input is high, all in the cycle after the access phase of the write, and is ignored otherwise. A restart clears the fatal state and the cause, the tags, the request credit counts and the response credit count, and the port then activates as described under Port activation. Counters and the error log are kept. The restart is the only partial reset.

Reset
=====

While rst_n is low every control flop is reset. No credit pulse is sent, pool_host_active_o is low, no response is sent, AWVALID, WVALID, ARVALID, RREADY and BREADY are low, PREADY is low and pool_irq_o is low. No port accepts a transfer while the logic behind it is in reset. rst_n is asserted asynchronously and released through a two-flop synchronizer, so the block leaves reset on the second rising edge of clk after rst_n rises.

RAM contents are not reset. From the first cycle out of reset the extent table clears every map (2048 cycles, all hosts in parallel), then sets STATUS.init_done and IRQ INIT_DONE. No credit is returned and no extent command runs before that. PREADY, RREADY and BREADY stay low in the first cycle out of reset and are available from the second, so an APB access that is waiting when reset ends completes in the second cycle. A host can send its first request in the cycle of its first credit pulse. No other RAM is read before it is written.

A reset in mid-traffic abandons every request and every AXI transaction in flight. The memory slaves must be reset together with the block, as AXI4 requires. A write whose B had not been received may or may not have changed memory. Every register returns to its reset value, the time base included.

Registers
=========

The registers are 32 bits wide at byte offsets. An access to an unmapped address completes with PSLVERR high and reads 0. An address whose bits [1:0] are not zero is unmapped. The host blocks of hosts at or above NUM_HOSTS, the channel blocks of channels at or above NUM_CHANNELS and MIN_RATE[c] for c at or above NUM_CHANNELS are unmapped. Bits not listed read 0 and ignore writes. A write to a read-only register and a read of a write-only register complete without error and have no effect, the read returning 0. PREADY is high in every access phase, so there are no wait states. Read data and PSLVERR are taken in the setup phase, so a read returns the state of the cycle before its access phase, and it sees every write whose access phase came before its own setup phase.

Writes honour PSTRB byte by byte. A byte whose strobe is clear keeps its value in every RW and shadowed field, IRQ_ENABLE, IRQ_STATUS (where it clears nothing) and the time registers. COMMIT, EXT_CMD, CTRL, TRACE_CTRL.arm and .stop and REPLAY_CTRL act only when PSTRB[0] is set, and any write to ERR_LOG clears it whatever the strobes.

The Access column of the register tables uses these terms.

================  ===============================================================================
Access            Meaning
================  ===============================================================================
RW                read and write
RW shadowed       read and write through a pending copy, applied by COMMIT (see below)
RO                read only
W1C               read, and a write of 1 clears the bit
WO                write-only pulse, a write acts once in the cycle after its access phase, reads 0
RO, write clears  read only, and any write clears every field of the register
================  ===============================================================================

Fields marked shadowed are written into a pending copy, which a read returns. A write of 1 to COMMIT bit 0 copies every pending field of every register to the active configuration, which changes as a whole one cycle after the COMMIT write. The rate buckets, the tracker shared pool and the response timeout take their values through registers of their own, so they apply a new value up to four cycles later than the active copy changes. Requests already captured are not affected. Pending and active copies both reset to the reset value.

Global registers
----------------

======  ==============  =======  ===============  ===========  ==========  ==================================================================
Offset  Register        Bits     Field            Access       Reset       Description
======  ==============  =======  ===============  ===========  ==========  ==================================================================
0x000   ID              [31:0]   id               RO           0x45444731  block identifier
0x004   BUILD           [3:0]    hosts            RO           build       NUM_HOSTS
\                       [7:4]    channels         RO           build       NUM_CHANNELS
\                       [16:8]   trackers         RO           build       TRACKERS
\                       [31:20]  records16        RO           build       LOG_RECORDS / 16
0x008   COMMIT          [0]      apply            WO           0           1 applies every pending shadowed field
0x00C   STATUS          [0]      init_done        RO           0           the map clear has finished
\                       [1]      ext_busy         RO           0           copy of EXT_STATUS.busy
\                       [15:8]   fatal_hosts      RO           0           bit 8+h is set while host h is fatal
0x010   IRQ_STATUS      [0]      extent_done      W1C          0           an extent command ended
\                       [1]      host_fatal       W1C          0           a host became fatal
\                       [2]      init_done        W1C          0           the map clear finished
\                       [3]      mem_error        W1C          0           SLVERR or DECERR on R or B of some channel, or a poisoned log read
\                       [4]      trace_stopped    W1C          0           TRACE_STATUS.stopped was set
\                       [5]      replay_diverged  W1C          0           replay diverged
\                       [6]      replay_done      W1C          0           every channel finished its replay
0x014   IRQ_ENABLE      [6:0]    enable           RW           0           bit i passes IRQ_STATUS bit i to pool_irq_o
0x018   INFLIGHT_LIMIT  [8:0]    limit            RW shadowed  112         second-class grants in flight per channel
0x01C   RSP_TIMEOUT     [19:0]   cycles           RW shadowed  0x10000     response timeout, 0 disables
0x020   TRACE_BASE      [11:0]   extent           RW shadowed  0           first pool extent of the trace region, 0 means none
0x024   TIME_LO         [31:0]   time             RW           0           time bits [31:0], see Time base
0x028   TIME_HI         [15:0]   time             RW           0           time bits [47:32], see Time base
0x040   EXT_OWNERS      [7:0]    set              RW           0           owner set of the next command, bits at or above NUM_HOSTS read 0
0x044   EXT_ENTRY       [11:0]   index            RW           0           host extent index
\                       [27:16]  pool_extent      RW           0           pool extent (add)
\                       [28]     read             RW           0           read right (add)
\                       [29]     write            RW           0           write right (add)
0x048   EXT_CMD         [1:0]    op               WO           0           1 add, 2 release, 0 and 3 do nothing
0x04C   EXT_STATUS      [0]      busy             RO           0           a command is running
\                       [1]      done             RO           0           the last command ended, cleared by the next command
\                       [6:4]    code             RO           0           outcome of the last command, see Extents
======  ==============  =======  ===============  ===========  ==========  ==================================================================

The BUILD value is 0x2000C048 in the large build, 0x08004012 in the small build and 0x02000422 in the formal build. An IRQ_STATUS bit is set by its event and cleared only by writing 1 to it. pool_irq_o is registered, and is high in the cycle after some bit is set in both IRQ_STATUS and IRQ_ENABLE.

Time base
---------

The time base is a 48-bit counter that starts at 0 after reset and counts up by one every cycle, wrapping from 2^48 - 1 to 0. A read of TIME_LO returns time bits [31:0] and latches bits [47:32], both from its setup phase, and the next read of TIME_HI returns the latched bits. A write to TIME_HI sets a pending upper half (reset 0), which is never read back. A write to TIME_LO loads the time base with the pending upper half and the written data (a byte with a clear strobe takes the current time), so the time base reads that value in the cycle after the access phase and counts up from there. The arrival timestamp of a request is the time base in cycle I1.

Host registers
--------------

The block of host h starts at 0x100 + 0x40 x h.

==========  ===========  =======  ===========  ================  ==========================  =======================================================
Offset      Register     Bits     Field        Access            Reset                       Description
==========  ===========  =======  ===========  ================  ==========================  =======================================================
+0x00       CTRL         [0]      restart      WO                0                           1 restarts the fatal port, see Restart
+0x04       WEIGHT       [7:0]    weight       RW shadowed       1                           DWRR quantum in lines
+0x08       MAX_RATE     [19:0]   rate         RW shadowed       0x10000                     max bucket rate, 4.16 lines per cycle
+0x0C       MAX_DEPTH    [15:0]   depth        RW shadowed       64                          max bucket depth in lines
+0x10       MIN_DEPTH    [15:0]   depth        RW shadowed       16                          min bucket depth in lines, every channel
+0x14       TRACKER      [8:0]    reserve      RW shadowed       TRACKERS / (2 x NUM_HOSTS)  tracker entries reserved per channel
\                        [24:16]  cap          RW shadowed       TRACKERS                    tracker entries at most per channel
+0x18       CREDITS      [4:0]    read         RW shadowed       16                          read allowance, 1 to 16
\                        [12:8]   write        RW shadowed       16                          write allowance, 1 to 16
+0x1C       STATUS       [0]      fatal        RO                0                           the port is fatal
\                        [1]      active       RO                0                           pool_host_active_o
\                        [7:4]    cause        RO                0                           fatal cause, 0 when not fatal
\                        [16:8]   outstanding  RO                0                           busy tags
+0x20 + 4c  MIN_RATE[c]  [19:0]   rate         RW shadowed       0                           min bucket rate on channel c, 4.16 lines per cycle
+0x30       ERR_LOG      [0]      valid        RO, write clears  0                           an ERR response has been sent since the log was cleared
\                        [3:1]    code         RO, write clears  0                           error code of the first such ERR
\                        [15:8]   tag          RO, write clears  0                           its tag
+0x34       REQ_COUNT    [31:0]   count        RO                0                           requests accepted (not discarded), wraps
+0x38       RSP_COUNT    [31:0]   count        RO                0                           responses sent at the port, wraps
+0x3C       ERR_COUNT    [31:0]   count        RO                0                           ERR responses sent at the port, wraps
==========  ===========  =======  ===========  ================  ==========================  =======================================================

The TRACKER reset value is 0x00C0000C in the large build, 0x00400010 in the small build and 0x00040001 in the formal build. A CREDITS allowance written as 0 is used as 1 and one above 16 as 16, and reads back as written. Any write to ERR_LOG clears it, whatever the data. REQ_COUNT counts requests that decode rejects, and RSP_COUNT and ERR_COUNT count their ERR responses. Responses dropped for a fatal host are not counted and not logged.

Channel registers
-----------------

The block of channel c starts at 0x400 + 0x40 x c. The counters below wrap at 2^32. The trace registers of the block, from +0x14 to +0x28, are listed under Trace capture and replay.

======  ==========  ======  =====  ======  =====  ============================================
Offset  Register    Bits    Field  Access  Reset  Description
======  ==========  ======  =====  ======  =====  ============================================
+0x00   GRANTS      [31:0]  count  RO      0      host requests granted, log commands excluded
+0x04   READS       [31:0]  count  RO      0      R beats
+0x08   WRITES      [31:0]  count  RO      0      W beats
+0x0C   MEM_ERRORS  [31:0]  count  RO      0      R or B handshakes with SLVERR or DECERR
+0x10   POISON      [31:0]  count  RO      0      R beats with RUSER 1
======  ==========  ======  =====  ======  =====  ============================================

READS, WRITES, MEM_ERRORS and POISON count log commands too. These counters clear only in reset, and reading one has no side effect.

Trace capture and replay
========================

Each channel can log its commits into a ring of records, which spills to a reserved region of the pool through the channel's own arbiter. A captured log can later be replayed: the channels then admit host requests only in the logged order, so a multi-host interleaving is reproduced exactly on every channel.

Records
-------

A record is 128 bits.

========  =================  ======================  ======================================  =====================  ====================
Bits      Field              Commit record (type 1)  Gap record (type 2)                     Start record (type 3)  Stop record (type 4)
========  =================  ======================  ======================================  =====================  ====================
[2:0]     type               1                       2                                       3                      4
[5:3]     reserved or cause  0                       0                                       trigger cause          stop cause
[8:6]     host               host                    0                                       0                      0
[11:9]    opcode             opcode                  0                                       0                      0
[19:12]   tag                tag                     0                                       0                      0
[55:20]   line               pool line               lost records, bits [35:0] of the count  0                      0
[79:56]   sequence           commit sequence number  first lost sequence number              next sequence number   next sequence number
[127:80]  time               arrival timestamp       time of writing                         cut time               time of the stop
========  =================  ======================  ======================================  =====================  ====================

A record of type 0 is padding, with every other field 0. Four records make one 512-bit ring line, record i of a line in bits [128i+127:128i], oldest at i = 0. The trigger causes are 1 host, 2 address range, 3 time window and 4 immediate (no trigger enabled). The stop causes are 1 window end, 2 record limit, 3 command and 4 region full.

The sequence number of a start or stop record is the channel's sequence counter when the record is written, that is the number that the channel's next host commit will take. Commits of requests that arrived before the cut can still take numbers after the start record (see Start), so the first commit record need not carry the start record's number.

Arming and triggers
-------------------

Software arms capture by writing 1 to TRACE_CTRL.arm. The arm is refused, and sets TRACE_STATUS.refused without any other effect, while TRACE_BASE or LOG_RESERVE is 0, while a capture is armed, running or flushing, or while replay is active. An arm that is taken clears TRACE_STATUS except damaged, and the TRACE_RECORDS, TRACE_DROPPED and TRACE_SPILLED counters of every channel and sets TRACE_STATUS.armed. The mode, trigger, window, record limit and TRACE_URGENT fields are taken at the arm and held until the capture has stopped, so writes to them during a capture take effect at the next arm. The arm cycle is the cycle after the access phase of the arm write, and a stop, a replay start or an abort likewise takes effect in the cycle after the access phase of its write. The fields taken at an arm are those written before it or by the same write. TRACE_BASE and LOG_RESERVE must not be changed by a COMMIT while a capture is armed, running or flushing, or while replay is active.

Capture then starts at the first enabled trigger:

=============  ==================================================================================================================================================
Trigger        Condition
=============  ==================================================================================================================================================
host (1)       a request of a host in TRACE_HOST_MASK passes the decode checks, and its arrival time is at or after the arm cycle
range (2)      a request whose pool line lies in [TRACE_RANGE_BASE, TRACE_RANGE_LIMIT] passes the decode checks, and its arrival time is at or after the arm cycle
window (3)     the time base is inside the window [TRACE_WINDOW_START, TRACE_WINDOW_END) in a cycle at or after the arm cycle
immediate (4)  no trigger is enabled, and capture starts in the arm cycle
=============  ==================================================================================================================================================

Host and range triggers are evaluated at decode, so a triggering request always passes the decode checks and is always logged. The window test is modular: time t is inside when (t - start) mod 2^48 < (end - start) mod 2^48, so a wrap of the time base inside a window is harmless, and a window whose start equals its end is empty.

The start of a capture is a cut in arrival time. The cut is the arrival time of the triggering request for host and range triggers (the earliest arrival when several requests trigger in one cycle), the first time base value inside the window for the window trigger, and the time base in the arm cycle for an immediate start. When several triggers fire in one cycle, the cause recorded is the one whose cut is earliest, host before range before window on a tie. The start record carries the cut time. Arrival times are compared with the cut modulo 2^48 as well: a request is post-cut when (arrival - cut) mod 2^48 < 2^47.

While capture is armed, a queue head is not eligible for a grant until its age (time base minus arrival time) is at least 8 cycles in the cycle of the pick. This costs at most three cycles of latency while armed and ensures that no request that arrived at or after the cut has committed before the start reaches the channels.

Start
-----

The start reaches every channel in the same cycle, five cycles after the cycle whose time base is the cut, and each channel writes its start record at once. TRACE_STATUS moves from armed to capturing. On each channel the start is followed by a drain:

#. No host request is granted until every command committed before the start has completed at memory (its R or B handshake). The first host grant is picked at the earliest in the cycle after the last of those handshakes.
#. A request that arrived before the cut (pre-cut) can then be granted. A request that arrived at or after the cut (post-cut) is not eligible until no pre-cut request for the channel remains in any host's queue or ingress pipeline.
#. While a pre-cut request remains for the channel, a host is not granted in two consecutive cycles.

The channel logs every host commit made after its drain, in commit order, until the stop. Each host's logged requests on a channel are therefore exactly its post-cut requests to that channel, from the first one on, and memory at the cut holds the result of every pre-cut request. A capture can be replayed when the hosts reissue their streams from the cut on memory that holds that state.

The capture rule holds from the start to the stop, and during replay:

* A queue head whose channel line is in flight on its channel (committed and not completed at memory, including a commit of the same cycle or of the previous cycle) is not eligible for a grant.
* A host is not granted on a channel in two consecutive cycles, because the line of the entry behind its head is not known in time. This rule also holds while capture is armed, so a host alone on a channel is served at half rate at most while capture is armed, runs or replays.
* Every command committed under the rule issues on AXI strictly in commit order, and a command committed after the rule ends never issues ahead of one committed under it.

The in-flight test may report a line as in flight when it is not, which only delays the head, and never when it is. For a pick in cycle t it compares the head with the grant committed in cycle t-1 and with the grant picked in cycle t-1, which commits in cycle t, and looks up a counting filter of 2048 buckets as it stood in cycle t-1. The bucket of a pool line is the XOR of its bits [10:0], [21:11] and [32:22] and of bits [35:33] zero-extended, so lines p and p XOR 0x4008 always share a bucket. The filter holds every command committed under the rule from the end of its commit cycle until the end of the second cycle after its R or B, and an R and a B of one bucket in one cycle lower its count by two. A grant picked while the rule holds is committed under the rule, also when its registered grant falls after the stop. At about 120 commands in flight, about 6% of heads find their bucket taken by another line and wait for up to one memory round trip. A head that waits is granted once no command of its bucket is in flight, in its turn among the other candidates, so it is never starved. Every command committed after the rule ends, woken or new, issues after every command committed under it. Together with the drain these rules make the AXI command sequence of each channel from its first logged command on equal its logged commit records, in order, for as long as capture runs.

Ring and spill
--------------

Each channel packs its records into a ring of LOG_RECORDS / 4 lines. A line is written into the ring when its four records are complete, or padded with type 0 records at the stop. The ring spills whole lines, oldest first, to the channel's part of the trace region through the log requester, a ninth requester of the channel arbiter with its own weight (LOG_WEIGHT) and tracker reserve (LOG_RESERVE). The n-th line of a capture (n = 0, 1, ...) is written to channel line (TRACE_BASE << (24 - k)) + n of its channel, so every channel has the same region size, (4096 - TRACE_BASE) x 2^(24 - k) lines, and every capture starts again at the first line of the region. Spill writes are WR commands with every strobe set and WUSER 0. A spill write to a region line n that is a multiple of 2048 is not requested while a spill write of the same channel to a region line from n - 4096 to n - 2049 still waits for its B, so that each B names its region line exactly. A spill write or log read answered with an error is handled as described under Failed log beats. Spill writes and log reads are not part of the compared command sequence and are not counted in GRANTS, and a command to the trace region never waits on a host command.

The log requester takes a tracker entry only within its reserve: it has fewer than LOG_RESERVE entries in use on the channel. LOG_RESERVE counts in the sum of reserves that defines the shared pool (see Trackers). The log requester is first class while its ring holds at least TRACE_URGENT lines, whenever the lossless hold below is on, and during replay. While second class it counts toward INFLIGHT_LIMIT like a host.

In lossless mode (TRACE_CTRL.best_effort 0) the arbiter grants no host request on a channel whose ring holds at least its size minus four lines while capture runs or flushes. This leaves room for the records still in the pipeline, so no record is lost. In best-effort mode a record that finds the ring and the line being packed both full is dropped and counted in TRACE_DROPPED. When room returns, a gap record with the number of records lost and the sequence number of the first lost commit is written before the next commit record. A start or stop record is never dropped. A stop record that waits for room keeps the time and sequence number of the cycle in which the stop reached the channel, and a gap record for records lost before the stop goes ahead of it. Only commit records that are written count toward TRACE_RECORD_LIMIT, and a line counts toward the region when it is complete.

A channel requests the stop with cause 4 when it has written all but four lines of its region, so the stop record and the flush still fit.

Stop and flush
--------------

Capture stops at the first of these:

* the time base leaves the window (window trigger enabled), cause 1
* a channel has logged TRACE_RECORD_LIMIT commit records (0 means no limit), cause 2
* a write of 1 to TRACE_CTRL.stop, cause 3
* a channel's region is full as above, cause 4

The stop reaches every channel in the same cycle, one cycle after a record limit, region or command cause and five cycles after the first time base value outside the window, and each channel writes its stop record after its last commit record. When several causes arise in one cycle, the lowest code is recorded. The window ends a capture only when the time base leaves it after having been inside it at or after the cut, so a capture started by a host or range trigger after the window has passed is not stopped by it. A channel that reaches the record limit logs no further commit record even before the stop reaches it, so it holds exactly TRACE_RECORD_LIMIT commit records. Each channel then pads its last line with type 0 records and spills its whole ring. TRACE_STATUS moves from capturing to flushing (capturing clear, stopped clear) and sets stopped, with the stop cause, once every spill write of every channel has received its B. IRQ TRACE_STOPPED is raised at the same time. A stop written while capture is armed and not started, including the cycle in which a trigger is seen, ends the arm: no record is written, stopped is set at once with cause 3, and IRQ TRACE_STOPPED is raised. A stop written at any other time has no effect, and so has a stop written together with an arm to an idle capture, which arms it. TRACE_STATUS.stop_cause is set together with stopped and reads 0 while the capture runs or flushes.

Replay
------

Replay is started by writing 1 to REPLAY_CTRL.start. The start is taken only on an idle pool: no host has an outstanding request, no extent command is busy, no capture is armed, running or flushing, no log command is in flight, and TRACE_BASE and LOG_RESERVE are not 0. A start that is not taken, including a start while replay is active, sets REPLAY_STATUS.refused and changes nothing else. A start that is taken clears REPLAY_STATUS and the divergence record, and sets REPLAY_STATUS.active. The pool must have the configuration of the capture (extents, TRACE_BASE and the per-host settings), and REPLAY_LENGTH of each channel must hold the number of commit records to replay there.

Each channel reads its log back from the first line of its region through the log requester (RD commands, with the same reserve and weight as spill writes), into its ring, and steps through the records in order. Padding and start records are skipped. A stop record ends the channel's replay. For each commit record only the named host is eligible on the channel, and only while its queue head has the record's opcode and pool line. The tag is not compared, because hosts allocate tags by completion timing, which replay changes on purpose. After a host grant no host is eligible in the next cycle, because the channel then moves to the next record, so a channel in replay grants host requests at half rate at most. The capture rule applies while a channel replays.

A channel is done when it has replayed REPLAY_LENGTH commit records or reached a stop record (at once when REPLAY_LENGTH is 0), and it then returns to live mode on its own. A done channel that kept its gate closed could hold a host's queue on that channel full, withhold that host's credits and so keep another channel from ever receiving its next logged request. When every channel is done, REPLAY_STATUS.active clears, done is set and IRQ REPLAY_DONE is raised.

A divergence is raised on a channel in replay when:

=====  ====================================================================================================================
Cause  Condition
=====  ====================================================================================================================
0      the named host's queue head is present and does not match the record's opcode and pool line
1      the record has not been granted for REPLAY_TIMEOUT cycles (0 disables the timeout)
2      the next record is a gap record, or of type 5 to 7
3      the named host is fatal or its port is not active
4      the next line of the log is marked as failed (see Failed log beats)
=====  ====================================================================================================================

REPLAY_LENGTH is taken at the start, and REPLAY_TIMEOUT applies at once. The timeout counts the cycles in which a record is presented to the arbiter without a grant. When several of causes 0 to 3 hold on a channel in one cycle, the lowest is reported. Cause 4 is tested alone, because a marked line presents no record. A channel does not become done in the cycle in which it diverges. A record that names a host at or above NUM_HOSTS diverges with cause 3 and observed valid clear. A divergence is reported two cycles after its condition, and a record granted in between is consumed.

A replay always advances, finishes or diverges. While a channel replays, a named host whose head matches the presented record in a cycle without a host grant, and whose other eligibility terms hold in that cycle, is granted in the next cycle in which it may take a tracker entry, unless the log requester is granted in that cycle. No other host is granted while a record is presented. With REPLAY_TIMEOUT not 0, a record is presented without a grant for at most REPLAY_TIMEOUT + 1 cycles, and the channel then diverges. While the log offers a line, a replaying channel keeps its gate closed without a presented record for at most 3 consecutive cycles in which it neither takes a line nor loads a record.

The first divergence is kept in REPLAY_DIV0 to REPLAY_DIV3 (the lowest channel when several diverge in one cycle), REPLAY_STATUS.diverged is set, active clears and IRQ REPLAY_DIVERGED is raised. Every channel falls back to live mode in the same cycle. Requests still queued are then served in live mode, every request is answered exactly once, and commands committed under the capture rule still issue before any later command. A write of 1 to REPLAY_CTRL.abort ends replay the same way without a divergence record, and without setting done or diverged. A divergence or the completion of the last channel in the cycle of an abort is reported as such, and the abort then has no effect.

Note that REPLAY_TIMEOUT 0 can hang a replay: a named host that stops sending without going fatal then holds its channel, and through its credits the other channels, for ever. Cause 3 keeps a fatal or inactive host from doing so.

=========  ===============  ==================================================================
Bits       Field            Meaning
=========  ===============  ==================================================================
[2:0]      type             5
[5:3]      cause            as in the table above
[7:6]      channel          channel of the divergence
[10:8]     host             host named by the record, 0 for causes 2 and 4
[13:11]    expected opcode  opcode of the record, 0 for causes 2 and 4
[16:14]    observed opcode  opcode of the named host's head, 0 when observed valid is clear
[17]       observed valid   the named host had a queue head on the channel, 0 for causes 2 and 4
[23:18]    reserved         0
[47:24]    sequence         sequence number of the record (the first lost number for a gap record), 0 for cause 4
[83:48]    expected line    pool line of the record, 0 for cause 2, the region line n of the marked line for cause 4
[119:84]   observed line    pool line of the named host's head, 0 when observed valid is clear
[127:120]  reserved         0
=========  ===============  ==================================================================

Failed log beats
----------------

A spill write whose B carries SLVERR or DECERR is a failed spill write. A log read whose R carries SLVERR or DECERR, or OKAY with RUSER 1, is a failed log read. EXOKAY is taken as OKAY. Both raise IRQ MEM_ERROR, including a poisoned log read and a failed log read that returns after the replay has ended, and count in MEM_ERRORS or POISON like any other handshake. A log read of the damaged line below raises IRQ MEM_ERROR only when its own response failed. A failed spill write still counts in TRACE_SPILLED.

Each channel keeps the lowest region line n whose spill write failed in the latest capture, in TRACE_DAMAGED_LO and TRACE_DAMAGED_HI with a valid bit, and TRACE_STATUS.damaged is set while any channel holds one. The later lines are still spilled. Both include every failed spill write of a capture from the cycle in which TRACE_STATUS.stopped is set. Both are cleared when a capture starts, not at the arm, because an arm that ends before its start writes nothing to the region and leaves the stored log as it was. Reset clears them as well, so the damage of a log is known only until the next reset.

A failed log read marks the ring line that it fills. A log read of the region line held in TRACE_DAMAGED on its channel marks its line whatever its response, so a line left in memory by an earlier capture is never replayed as part of this one. A marked line is never decoded: it never counts as padding, none of its records is skipped or presented to the arbiter, and it is reached only after every record of the lines before it. When a channel's replay reaches a marked line, the channel diverges with cause 4. Records before the marked line replay normally, and every channel returns to live mode as for any divergence. A channel that is done before it reaches a marked line raises no divergence for it, because log reads run ahead of the replayed records.

Trace and replay registers
--------------------------

Offsets written as ch +x lie in the block of every channel (see Channel registers), and the others in the global block.

========  =====================  ======  ==============  ===========  ===============  ===================================================
Offset    Register               Bits    Field           Access       Reset            Description
========  =====================  ======  ==============  ===========  ===============  ===================================================
0x080     TRACE_CTRL             [0]     arm             WO           0                1 arms capture
\                                [1]     stop            WO           0                1 stops capture
\                                [2]     best_effort     RW           0                0 lossless, 1 best effort
\                                [4]     host_trigger    RW           0                enable the host trigger
\                                [5]     range_trigger   RW           0                enable the address range trigger
\                                [6]     window_trigger  RW           0                enable the time window trigger
0x084     TRACE_STATUS           [0]     armed           RO           0                waiting for a trigger
\                                [1]     capturing       RO           0                capture running
\                                [2]     stopped         RO           0                capture stopped and flushed
\                                [3]     refused         RO           0                the last arm was refused
\                                [6:4]   stop_cause      RO           0                as in the stop record
\                                [8]     lost            RO           0                records were dropped
\                                [9]     damaged         RO           0                a spill write of the latest capture failed
0x088     TRACE_HOST_MASK        [7:0]   hosts           RW           0                hosts that trigger, bits at or above NUM_HOSTS read 0
0x090     TRACE_RANGE_BASE_LO    [31:0]  line            RW           0                pool line bits [31:0]
0x094     TRACE_RANGE_BASE_HI    [3:0]   line            RW           0                pool line bits [35:32]
0x098     TRACE_RANGE_LIMIT_LO   [31:0]  line            RW           0                pool line bits [31:0], inclusive
0x09C     TRACE_RANGE_LIMIT_HI   [3:0]   line            RW           0                pool line bits [35:32]
0x0A0     TRACE_WINDOW_START_LO  [31:0]  time            RW           0                time bits [31:0]
0x0A4     TRACE_WINDOW_START_HI  [15:0]  time            RW           0                time bits [47:32]
0x0A8     TRACE_WINDOW_END_LO    [31:0]  time            RW           0                time bits [31:0], exclusive
0x0AC     TRACE_WINDOW_END_HI    [15:0]  time            RW           0                time bits [47:32]
0x0B0     TRACE_RECORD_LIMIT     [31:0]  records         RW           0                commit records per channel, 0 means none
0x0B4     TRACE_URGENT           [11:0]  lines           RW           LOG_RECORDS / 8  ring level that makes the log requester first class
0x0B8     LOG_WEIGHT             [7:0]   weight          RW shadowed  1                DWRR quantum of the log requester
0x0BC     LOG_RESERVE            [8:0]   reserve         RW shadowed  see below        tracker entries reserved for the log requester
0x0C0     REPLAY_CTRL            [0]     start           WO           0                1 starts replay
\                                [1]     abort           WO           0                1 returns every channel to live mode
0x0C4     REPLAY_STATUS          [0]     active          RO           0                replay running
\                                [1]     diverged        RO           0                a divergence was raised
\                                [2]     done            RO           0                every record replayed
\                                [3]     refused         RO           0                the last start was refused
0x0C8     REPLAY_TIMEOUT         [19:0]  cycles          RW           0x10000          wait limit per record, 0 disables
0x0D0     REPLAY_DIV0            [31:0]  record          RO           0                divergence record bits [31:0]
0x0D4     REPLAY_DIV1            [31:0]  record          RO           0                bits [63:32]
0x0D8     REPLAY_DIV2            [31:0]  record          RO           0                bits [95:64]
0x0DC     REPLAY_DIV3            [31:0]  record          RO           0                bits [127:96]
ch +0x14  TRACE_RECORDS          [31:0]  records         RO           0                commit records logged by the channel
ch +0x18  TRACE_DROPPED          [31:0]  records         RO           0                records dropped in best-effort mode
ch +0x1C  REPLAY_LENGTH          [31:0]  records         RW           0                commit records to replay on the channel
ch +0x20  TRACE_SPILLED          [31:0]  lines           RO           0                ring lines spilled by the channel
ch +0x24  TRACE_DAMAGED_LO       [31:0]  line            RO           0                lowest region line with a failed spill write, bits [31:0]
ch +0x28  TRACE_DAMAGED_HI       [3:0]   line            RO           0                bits [35:32]
\                                [31]    valid           RO           0                a spill write of the latest capture failed on the channel
========  =====================  ======  ==============  ===========  ===============  ===================================================

The LOG_RESERVE reset value is the larger of 1 and TRACKERS x 11 / 64, rounded down: 33 in the large build, 11 in the small build and 1 in the formal build. It is enough for a fifth of a channel's bandwidth-delay product, so the spill keeps up with a saturated channel. The three channel counters are cleared by an arm that is taken, and count up to 2^32 - 1, where they stay. TRACE_STATUS.lost is set when some channel drops a record while capture runs or flushes.

Latency
=======

The figures below hold for a block with no queueing, no same-line wait and memory that takes every command at once. A request whose queue head appears in the cycle the entry ahead of it is popped can be picked one cycle earlier, at t+5.

=============================================  ======
Path                                           Cycles
=============================================  ======
message at the port to queue head              5
queue head to pick, idle queue                 1
pick to commit (registered grant)              1
commit to AR or AW                             5
R or B handshake to the response at the port   7
read latency through the block                 19
=============================================  ======

The read latency is the time from a RD at the port to its DATA at the port, less the cycles from the AR handshake to the R handshake, and is the sum of the paths above.

A request passes these stages. Cycle t is the cycle in which the message is at the port, and p is its pick cycle.

==========  =====  ============================================================================
Stage       Cycle  Work
==========  =====  ============================================================================
I0          t      message at the port
I1          t+1    registered message, checks, tag set busy, arrival timestamp, map lookup
I2          t+2    map RAM read
I3          t+3    registered map entry checked, channel decoded
I4          t+4    enqueue into the channel header FIFO and, for a write, the data bank
head        t+5    prefetched head flop, eligibility registered from it
pick        p      pick, pop and tracker entry, p is t+6 in an idle queue
H1          p+1    commit, the registered grant, line compared with the CAM
H2          p+2    entry written as youngest, chained or ready
list        p+3    entry at the head of the issue list
issue       p+4    issue register taken by the tracker, write data bank read
S1          p+5    entry fields registered
AR or AW    p+6    command presented with the entry as ID, a write's W at the earliest
==========  =====  ============================================================================

A response returns through these stages. Cycle r is the cycle of the R or B handshake.

==========  =====  ============================================================================
Stage       Cycle  Work
==========  =====  ============================================================================
R or B      r      handshake
complete    r+1    registered beat, read data buffer written, hazard completion
ready       r+2    entry joins its host's ready list on the channel
move        r+3    host picked on the channel, read data buffer read
free        r+4    entry freed, response fields read
staging     r+5    response in the (channel, host) staging FIFO, picked, credit taken
select      r+6    source selected, response register loaded
port        r+7    response at the port, tag released
==========  =====  ============================================================================

Protocol models
===============

.. include:: protocol_models.rst
